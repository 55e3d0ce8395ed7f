// =============================================================================
// tbr_gsub_walker.sv : per-port input buffer and GOOSE BER walker
// =============================================================================

module tbr_gsub_walker
  import tbr_pkg::*;
  import tbr_gsub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // receive stream and classification of this port
    input rx_word_t             i_word,
    input logic                 i_cls_valid,
    input logic                 i_cls_sub_valid,
    input logic     [SUB_W-1:0] i_cls_sub,

    // scalar configuration lookup
    output logic     [SUB_W-1:0] o_cfg_sub,
    input  sub_cfg_t             i_cfg,

    // member words, data in the cycle after the grant
    output logic                o_mem_req,
    output logic [MWORD_AW-1:0] o_mem_addr,
    input  logic                i_mem_gnt,
    input  logic [ MWORD_W-1:0] i_mem_data,

    // configuration commit in progress
    input logic             i_busy,
    input logic [SUB_W-1:0] i_busy_sub,

    // the result is held until the pending frame can take it
    output walk_result_t o_result,
    input  logic         i_result_ready,

    // a frame start found the input buffer full
    output logic o_start_lost
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [3:0] {
    W_IDLE,
    W_ETH,
    W_WAIT_CLS,
    W_TAG,
    W_LEN,
    W_LENX,
    W_INT,
    W_BOOL,
    W_SKIP,
    W_REST,
    W_FIN
  } wstate_e;

  typedef enum logic [1:0] {
    INT_TAL,
    INT_ST,
    INT_SQ
  } int_kind_e;

  // ===========================================================================
  // Input buffer
  // ===========================================================================

  inbuf_entry_t             head;
  logic                     head_valid;
  logic                     pop;
  logic                     cls_valid_r;
  logic                     cls_sub_valid_r;
  logic         [SUB_W-1:0] cls_sub_r;

  tbr_gsub_inbuf u_inbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_word         (i_word),
      .i_cls_valid    (i_cls_valid),
      .i_cls_sub_valid(i_cls_sub_valid),
      .i_cls_sub      (i_cls_sub),
      .o_head         (head),
      .o_head_valid   (head_valid),
      .i_pop          (pop),
      .o_start_lost   (o_start_lost),
      .o_cls_valid    (cls_valid_r),
      .o_cls_sub_valid(cls_sub_valid_r),
      .o_cls_sub      (cls_sub_r)
  );

  // ===========================================================================
  // Head word and byte
  // ===========================================================================

  logic       head_empty_end;
  logic       byte_avail;
  logic [1:0] bi_r;
  logic [7:0] in_byte;
  logic       word_last_byte;

  assign head_empty_end = head_valid && head.eof && (head.nbytes == 3'd0);
  assign byte_avail     = head_valid && !head_empty_end;
  assign in_byte        = head.data[8*bi_r+:8];
  assign word_last_byte = ({1'b0, bi_r} == (head.nbytes - 3'd1));

  // ===========================================================================
  // Walk state
  // ===========================================================================

  wstate_e                        state_r;
  wstate_e                        state_nxt;
  logic        [       LEN_W-1:0] off_r;
  logic        [       LEN_W-1:0] off_nxt;
  logic        [             7:0] etype_hi_r;
  logic        [             7:0] etype_hi_nxt;
  logic                           vlan_r;
  logic                           vlan_nxt;
  logic                           goose_r;
  logic                           goose_nxt;
  logic        [             1:0] level_r;
  logic        [             1:0] level_nxt;
  logic        [       OFF_W-1:0] end1_r;
  logic        [       OFF_W-1:0] end1_nxt;
  logic        [       OFF_W-1:0] end2_r;
  logic        [       OFF_W-1:0] end2_nxt;
  logic        [       OFF_W-1:0] end3_r;
  logic        [       OFF_W-1:0] end3_nxt;
  logic        [       OFF_W-1:0] end_cur_r;
  logic        [       OFF_W-1:0] end_cur_nxt;
  logic        [       OFF_W-1:0] remain_r;
  logic        [       OFF_W-1:0] remain_nxt;
  logic                           end_open;
  logic                           end_close;
  logic        [       OFF_W-1:0] skip_last_r;
  logic        [       OFF_W-1:0] skip_last_nxt;
  logic        [             7:0] tag_r;
  logic        [             7:0] tag_nxt;
  logic                           at_end_r;
  logic                           at_end_nxt;
  logic        [   LEN_SAT_W-1:0] len_acc_r;
  logic        [   LEN_SAT_W-1:0] len_acc_nxt;
  logic                           len_big_r;
  logic                           len_big_nxt;
  logic        [             2:0] lenx_r;
  logic        [             2:0] lenx_nxt;
  int_kind_e                      int_kind_r;
  int_kind_e                      int_kind_nxt;
  logic        [             2:0] int_left_r;
  logic        [             2:0] int_left_nxt;
  logic                           int_first_r;
  logic                           int_first_nxt;
  logic        [            31:0] int_acc_r;
  logic        [            31:0] int_acc_nxt;
  logic                           seen_tal_r;
  logic                           seen_tal_nxt;
  logic                           seen_st_r;
  logic                           seen_st_nxt;
  logic                           seen_sq_r;
  logic                           seen_sq_nxt;
  logic                           seen_data_r;
  logic                           seen_data_nxt;
  logic        [            31:0] tal_r;
  logic        [            31:0] tal_nxt;
  logic        [            31:0] st_r;
  logic        [            31:0] st_nxt;
  logic        [            31:0] sq_r;
  logic        [            31:0] sq_nxt;
  logic        [    MEMBER_N-1:0] bits_r;
  logic        [    MEMBER_N-1:0] bits_nxt;
  logic        [MEMBER_IDX_W-1:0] member_r;
  logic        [MEMBER_IDX_W-1:0] member_nxt;
  logic        [             8:0] idx2_r;
  logic        [             8:0] idx2_nxt;
  logic        [             7:0] idx3_r;
  logic        [             7:0] idx3_nxt;
  logic        [             7:0] top_r;
  logic        [             7:0] top_nxt;
  logic                           bad_r;
  logic                           bad_nxt;
  logic                           pdu_ok_r;
  logic                           pdu_ok_nxt;
  logic                           done_r;
  logic                           done_nxt;
  logic                           abort_r;
  logic                           abort_nxt;
  logic                           subscribed_r;
  logic                           subscribed_nxt;
  logic                           overrun_r;
  logic                           overrun_fin_nxt;
  logic        [       SUB_W-1:0] sub_r;
  logic        [       SUB_W-1:0] sub_nxt;
  sub_cfg_t                       cfg_r;
  sub_cfg_t                       cfg_nxt;

  logic                           consume;
  logic                           pop_word;
  logic                           frame_end;
  logic                           new_walk;

  // ===========================================================================
  // Member window
  // ===========================================================================

  logic                           fetch_active;
  logic                           member_live;
  logic                           member_ready;
  logic                           member_avail;
  member_pos_t                    member;

  assign fetch_active = subscribed_r && (state_r inside {W_TAG, W_LEN, W_LENX, W_INT, W_BOOL,
                                                          W_SKIP});
  assign member_live = (member_r < cfg_r.count);
  assign member_avail = !member_live || member_ready;

  tbr_gsub_members u_members (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_new_walk(new_walk),
      .i_active  (fetch_active),
      .i_sub     (sub_r),
      .i_count   (cfg_r.count),
      .i_index   (member_r),
      .o_member  (member),
      .o_ready   (member_ready),
      .o_mem_req (o_mem_req),
      .o_mem_addr(o_mem_addr),
      .i_mem_gnt (i_mem_gnt),
      .i_mem_data(i_mem_data)
  );

  // ===========================================================================
  // Element header decode
  // ===========================================================================

  logic      [    OFF_W-1:0] end_cur;
  logic                      at_end;
  logic                      next_at_end;
  logic      [LEN_SAT_W-1:0] len_acc_step;
  logic                      len_big_step;
  logic                      hdr_done;
  logic      [LEN_SAT_W-1:0] hdr_len;
  logic      [    OFF_W-1:0] child_end;
  logic      [    OFF_W-1:0] child_last;
  logic      [    OFF_W-1:0] off_next;
  logic                      hdr_over;
  logic                      int_tag;
  int_kind_e                 int_tag_kind;
  logic                      int_tag_seen;
  logic                      member_here;
  logic                      is_bool;
  logic                      eth_last;
  logic      [    OFF_W-1:0] pdu_end_fcs;

  // The end of the element being walked is kept in a register beside the
  // level, so no level select stands in front of the header checks.
  assign end_cur = end_cur_r;

  assign at_end = (level_r != 2'd0) && ({2'b00, off_r} == end_cur);
  assign off_next = {2'b00, off_r} + OFF_W'(1);
  assign next_at_end = (level_r != 2'd0) && (off_next == end_cur);
  assign len_acc_step = {len_acc_r[3:0], in_byte};
  assign len_big_step = len_big_r || (len_acc_r[11:4] != '0);
  assign hdr_done = (state_r == W_LEN && !in_byte[7]) || (state_r == W_LENX && lenx_r == 3'd1);
  assign hdr_len      = (state_r == W_LEN) ? LEN_SAT_W'(in_byte[6:0])
                                           : (len_big_step ? '1 : len_acc_step);
  assign child_last = {2'b00, off_r} + {1'b0, hdr_len};
  assign child_end = off_next + {1'b0, hdr_len};

  // The bytes left in the parent from this one on are kept in a register, so
  // the length octet meets a compare and no adder on its way to the state
  // decode. With at_end clear at least one is left, and the child fits when
  // its length is less than that.
  assign hdr_over = (level_r != 2'd0) && (at_end || ({1'b0, hdr_len} >= remain_r));

  assign int_tag = (tag_r == TAG_TAL) || (tag_r == TAG_STNUM) || (tag_r == TAG_SQNUM);
  assign int_tag_kind = (tag_r == TAG_TAL) ? INT_TAL : (tag_r == TAG_STNUM) ? INT_ST : INT_SQ;
  assign int_tag_seen = (tag_r == TAG_TAL) ? seen_tal_r : (tag_r == TAG_STNUM) ? seen_st_r
                                                                               : seen_sq_r;
  assign is_bool = (tag_r == TAG_BOOLEAN) && (hdr_len == LEN_SAT_W'(1));

  // a member the walk has passed stays pending and fails its parent's close
  always_comb begin
    member_here = 1'b0;
    if (member_live) begin
      if (level_r == 2'd2) begin
        member_here = ({1'b0, member.element} == idx2_r);
      end else begin
        member_here = member.nested && (member.element == top_r)
                      && ({1'b0, member.inner} == idx3_r);
      end
    end
  end

  assign eth_last    = vlan_r ? (off_r == LEN_W'(PDU_START_VLAN - 1))
                              : (off_r == LEN_W'(PDU_START - 1));
  assign pdu_end_fcs = end1_r + OFF_W'(FCS_BYTES);

  // ===========================================================================
  // Walk
  // ===========================================================================

  always_comb begin
    state_nxt       = state_r;
    off_nxt         = off_r;
    etype_hi_nxt    = etype_hi_r;
    vlan_nxt        = vlan_r;
    goose_nxt       = goose_r;
    level_nxt       = level_r;
    end1_nxt        = end1_r;
    end2_nxt        = end2_r;
    end3_nxt        = end3_r;
    skip_last_nxt   = skip_last_r;
    tag_nxt         = tag_r;
    at_end_nxt      = at_end_r;
    len_acc_nxt     = len_acc_r;
    len_big_nxt     = len_big_r;
    lenx_nxt        = lenx_r;
    int_kind_nxt    = int_kind_r;
    int_left_nxt    = int_left_r;
    int_first_nxt   = int_first_r;
    int_acc_nxt     = int_acc_r;
    seen_tal_nxt    = seen_tal_r;
    seen_st_nxt     = seen_st_r;
    seen_sq_nxt     = seen_sq_r;
    seen_data_nxt   = seen_data_r;
    tal_nxt         = tal_r;
    st_nxt          = st_r;
    sq_nxt          = sq_r;
    bits_nxt        = bits_r;
    member_nxt      = member_r;
    idx2_nxt        = idx2_r;
    idx3_nxt        = idx3_r;
    top_nxt         = top_r;
    bad_nxt         = bad_r;
    pdu_ok_nxt      = pdu_ok_r;
    done_nxt        = done_r;
    subscribed_nxt  = subscribed_r;
    sub_nxt         = sub_r;
    cfg_nxt         = cfg_r;
    overrun_fin_nxt = overrun_r;
    abort_nxt       = abort_r || (subscribed_r && i_busy && (i_busy_sub == sub_r));
    consume         = 1'b0;
    pop_word        = 1'b0;
    frame_end       = 1'b0;
    new_walk        = 1'b0;
    end_open        = 1'b0;
    end_close       = 1'b0;

    if (state_r == W_IDLE) begin
      // frame start clears the walk
      if (head_valid) begin
        if (head.sof) begin
          state_nxt      = W_ETH;
          off_nxt        = '0;
          vlan_nxt       = 1'b0;
          goose_nxt      = 1'b0;
          level_nxt      = 2'd0;
          seen_tal_nxt   = 1'b0;
          seen_st_nxt    = 1'b0;
          seen_sq_nxt    = 1'b0;
          seen_data_nxt  = 1'b0;
          bits_nxt       = '0;
          member_nxt     = '0;
          bad_nxt        = 1'b0;
          pdu_ok_nxt     = 1'b0;
          done_nxt       = 1'b0;
          abort_nxt      = 1'b0;
          subscribed_nxt = 1'b0;
        end else begin
          // a stray word, or the end of a frame whose start was lost
          pop_word  = 1'b1;
          frame_end = head.eof;
        end
      end
    end else if (state_r == W_FIN) begin
      if (i_result_ready) begin
        state_nxt      = W_IDLE;
        subscribed_nxt = 1'b0;
      end
    end else if (head_valid && head.sof && bi_r == 2'd0 && off_r != '0) begin
      // a frame start inside a frame: the old frame lost its end
      state_nxt      = W_IDLE;
      subscribed_nxt = 1'b0;
    end else if (head_empty_end) begin
      pop_word  = 1'b1;
      frame_end = 1'b1;
    end else begin
      case (state_r)
        W_ETH: begin
          if (byte_avail) begin
            consume = 1'b1;
            if (off_r == LEN_W'(12) || (vlan_r && off_r == LEN_W'(16))) begin
              etype_hi_nxt = in_byte;
            end
            if (off_r == LEN_W'(13)) begin
              vlan_nxt  = ({etype_hi_r, in_byte} == ETYPE_VLAN);
              goose_nxt = ({etype_hi_r, in_byte} == ETYPE_GOOSE);
            end
            if (vlan_r && off_r == LEN_W'(17)) begin
              goose_nxt = ({etype_hi_r, in_byte} == ETYPE_GOOSE);
            end
            if (off_r > LEN_W'(13) && eth_last) state_nxt = W_WAIT_CLS;
          end
        end

        W_WAIT_CLS: begin
          if (cls_valid_r) begin
            new_walk       = 1'b1;
            subscribed_nxt = cls_sub_valid_r && i_cfg.enable;
            sub_nxt        = cls_sub_r;
            cfg_nxt        = i_cfg;
            abort_nxt      = i_busy && (i_busy_sub == cls_sub_r);
            level_nxt      = 2'd0;
            if (!(cls_sub_valid_r && i_cfg.enable)) begin
              state_nxt = W_REST;
            end else if (!goose_r) begin
              bad_nxt   = 1'b1;
              state_nxt = W_REST;
            end else begin
              state_nxt = W_TAG;
            end
          end
        end

        W_TAG: begin
          if (at_end) begin
            // close the innermost open element
            if (level_r == 2'd3) begin
              if (member_avail) begin
                if (member_live && member.nested && member.element == top_r) begin
                  bad_nxt   = 1'b1;
                  state_nxt = W_REST;
                end else begin
                  level_nxt = 2'd2;
                  end_close = 1'b1;
                end
              end
            end else if (level_r == 2'd2) begin
              if (member_live) begin
                bad_nxt   = 1'b1;
                state_nxt = W_REST;
              end else begin
                level_nxt     = 2'd1;
                seen_data_nxt = 1'b1;
                end_close     = 1'b1;
              end
            end else begin
              if (!(seen_tal_r && seen_st_r && seen_sq_r) || member_live) begin
                bad_nxt = 1'b1;
              end else begin
                done_nxt = 1'b1;
              end
              state_nxt = W_REST;
            end
          end else if (byte_avail && (level_r < 2'd2 || member_avail)) begin
            consume = 1'b1;
            tag_nxt = in_byte;
            if (level_r == 2'd0) begin
              if (in_byte != cfg_r.pdu_tag) begin
                bad_nxt   = 1'b1;
                state_nxt = W_REST;
              end else begin
                state_nxt = W_LEN;
              end
            end else if (in_byte[4:0] == 5'h1F) begin
              bad_nxt   = 1'b1;
              state_nxt = W_REST;
            end else begin
              state_nxt = W_LEN;
            end
          end
        end

        W_LEN, W_LENX: begin
          // A header byte at the parent's end is never read. The test uses the
          // registered copy of at_end to keep it off the length decode path.
          if (at_end_r) begin
            bad_nxt   = 1'b1;
            state_nxt = W_REST;
          end else if (byte_avail) begin
            consume = 1'b1;
            if (state_r == W_LEN && in_byte[7]) begin
              if (in_byte == 8'h80 || in_byte[6:0] > 7'd4) begin
                bad_nxt   = 1'b1;
                state_nxt = W_REST;
              end else begin
                lenx_nxt    = in_byte[2:0];
                len_acc_nxt = '0;
                len_big_nxt = 1'b0;
                state_nxt   = W_LENX;
              end
            end else if (state_r == W_LENX && !hdr_done) begin
              lenx_nxt    = lenx_r - 3'd1;
              len_acc_nxt = len_acc_step;
              len_big_nxt = len_big_step;
            end

            if (hdr_done) begin
              if (hdr_over) begin
                bad_nxt   = 1'b1;
                state_nxt = W_REST;
              end else begin
                // skip unless a case below takes the element
                skip_last_nxt = child_last;
                state_nxt     = (hdr_len == '0) ? W_TAG : W_SKIP;
                case (level_r)
                  2'd0: begin
                    end1_nxt   = child_end;
                    pdu_ok_nxt = 1'b1;
                    level_nxt  = 2'd1;
                    state_nxt  = W_TAG;
                    end_open   = 1'b1;
                  end
                  2'd1: begin
                    if (int_tag) begin
                      if (int_tag_seen || hdr_len == '0 || hdr_len > LEN_SAT_W'(5)) begin
                        bad_nxt   = 1'b1;
                        state_nxt = W_REST;
                      end else begin
                        int_kind_nxt  = int_tag_kind;
                        int_left_nxt  = hdr_len[2:0];
                        int_first_nxt = 1'b1;
                        int_acc_nxt   = '0;
                        state_nxt     = W_INT;
                      end
                    end else if (tag_r == cfg_r.data_tag && !seen_data_r) begin
                      end2_nxt  = child_end;
                      level_nxt = 2'd2;
                      idx2_nxt  = '0;
                      state_nxt = W_TAG;
                      end_open  = 1'b1;
                    end
                  end
                  2'd2: begin
                    idx2_nxt = (idx2_r == '1) ? idx2_r : idx2_r + 9'd1;
                    if (member_here && !member.nested) begin
                      if (is_bool) begin
                        state_nxt = W_BOOL;
                      end else begin
                        bad_nxt   = 1'b1;
                        state_nxt = W_REST;
                      end
                    end else if (member_here) begin
                      if (tag_r[5]) begin
                        end3_nxt  = child_end;
                        top_nxt   = idx2_r[7:0];
                        idx3_nxt  = '0;
                        level_nxt = 2'd3;
                        state_nxt = W_TAG;
                        end_open  = 1'b1;
                      end else begin
                        bad_nxt   = 1'b1;
                        state_nxt = W_REST;
                      end
                    end
                  end
                  default: begin
                    idx3_nxt = (idx3_r == '1) ? idx3_r : idx3_r + 8'd1;
                    if (member_here) begin
                      if (is_bool) begin
                        state_nxt = W_BOOL;
                      end else begin
                        bad_nxt   = 1'b1;
                        state_nxt = W_REST;
                      end
                    end
                  end
                endcase
              end
            end
          end
        end

        W_INT: begin
          if (byte_avail) begin
            consume = 1'b1;
            if (int_first_r && ((int_left_r == 3'd5 && in_byte != 8'h00)
                                || (int_left_r != 3'd5 && in_byte[7]))) begin
              bad_nxt   = 1'b1;
              state_nxt = W_REST;
            end else begin
              int_acc_nxt   = {int_acc_r[23:0], in_byte};
              int_first_nxt = 1'b0;
              int_left_nxt  = int_left_r - 3'd1;
              if (int_left_r == 3'd1) begin
                state_nxt = W_TAG;
                case (int_kind_r)
                  INT_TAL: begin
                    tal_nxt      = {int_acc_r[23:0], in_byte};
                    seen_tal_nxt = 1'b1;
                  end
                  INT_ST: begin
                    st_nxt      = {int_acc_r[23:0], in_byte};
                    seen_st_nxt = 1'b1;
                  end
                  default: begin
                    sq_nxt      = {int_acc_r[23:0], in_byte};
                    seen_sq_nxt = 1'b1;
                  end
                endcase
              end
            end
          end
        end

        W_BOOL: begin
          if (byte_avail) begin
            consume                 = 1'b1;
            bits_nxt[member_r[4:0]] = (in_byte != 8'h00);
            member_nxt              = member_r + 1'b1;
            state_nxt               = W_TAG;
          end
        end

        W_SKIP: begin
          if (byte_avail) begin
            consume = 1'b1;
            if ({2'b00, off_r} == skip_last_r) state_nxt = W_TAG;
          end
        end

        W_REST: begin
          if (head_valid) begin
            pop_word  = 1'b1;
            frame_end = head.eof;
          end
        end

        default: begin
          state_nxt = W_IDLE;
        end
      endcase

      if (consume) begin
        off_nxt    = off_r + 1'b1;
        at_end_nxt = next_at_end;
        if (head.eof && word_last_byte) frame_end = 1'b1;
      end
    end

    if (frame_end) begin
      state_nxt       = W_FIN;
      overrun_fin_nxt = head.overrun;
    end
  end

  assign pop       = (consume && word_last_byte) || pop_word;
  assign o_cfg_sub = cls_sub_r;

  // ===========================================================================
  // Frame length from the words taken
  // ===========================================================================

  // Count the length here rather than at the buffer input, because end words
  // of later frames can reach the buffer before the walk of this one ends.
  logic [LEN_W-1:0] frame_len_r;
  logic [LEN_W-1:0] len_base;
  logic [  LEN_W:0] len_sum;

  assign len_base = head.sof ? '0 : frame_len_r;
  assign len_sum  = {1'b0, len_base} + (LEN_W + 1)'(head.nbytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_len_r <= '0;
    end else if (pop) begin
      frame_len_r <= len_sum[LEN_W] ? '1 : len_sum[LEN_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= W_IDLE;
      bi_r         <= '0;
      off_r        <= '0;
      vlan_r       <= 1'b0;
      goose_r      <= 1'b0;
      level_r      <= '0;
      lenx_r       <= '0;
      int_kind_r   <= INT_TAL;
      int_left_r   <= '0;
      int_first_r  <= 1'b0;
      seen_tal_r   <= 1'b0;
      seen_st_r    <= 1'b0;
      seen_sq_r    <= 1'b0;
      seen_data_r  <= 1'b0;
      member_r     <= '0;
      idx2_r       <= '0;
      idx3_r       <= '0;
      top_r        <= '0;
      bad_r        <= 1'b0;
      pdu_ok_r     <= 1'b0;
      done_r       <= 1'b0;
      abort_r      <= 1'b0;
      subscribed_r <= 1'b0;
      overrun_r    <= 1'b0;
      sub_r        <= '0;
      cfg_r        <= SUB_CFG_RESET;
      len_big_r    <= 1'b0;
      at_end_r     <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      bi_r         <= pop ? 2'd0 : (consume ? bi_r + 2'd1 : bi_r);
      off_r        <= off_nxt;
      vlan_r       <= vlan_nxt;
      goose_r      <= goose_nxt;
      level_r      <= level_nxt;
      lenx_r       <= lenx_nxt;
      int_kind_r   <= int_kind_nxt;
      int_left_r   <= int_left_nxt;
      int_first_r  <= int_first_nxt;
      seen_tal_r   <= seen_tal_nxt;
      seen_st_r    <= seen_st_nxt;
      seen_sq_r    <= seen_sq_nxt;
      seen_data_r  <= seen_data_nxt;
      member_r     <= member_nxt;
      idx2_r       <= idx2_nxt;
      idx3_r       <= idx3_nxt;
      top_r        <= top_nxt;
      bad_r        <= bad_nxt;
      pdu_ok_r     <= pdu_ok_nxt;
      done_r       <= done_nxt;
      abort_r      <= abort_nxt;
      subscribed_r <= subscribed_nxt;
      overrun_r    <= overrun_fin_nxt;
      sub_r        <= sub_nxt;
      cfg_r        <= cfg_nxt;
      len_big_r    <= len_big_nxt;
      at_end_r     <= at_end_nxt;
    end
  end

  // Kept end and bytes left. A child takes its own end, a close returns to
  // the end of the parent, and the decision picks among values formed before.
  logic [OFF_W-1:0] end_parent;
  logic [OFF_W-1:0] remain_parent;
  logic [OFF_W-1:0] remain_step;

  assign end_parent = (level_r == 2'd3) ? end2_r : end1_r;
  assign remain_parent = end_parent - {2'b00, off_r};
  assign remain_step = consume ? remain_r - OFF_W'(1) : remain_r;

  always_comb begin
    if (end_open) begin
      end_cur_nxt = child_end;
      remain_nxt  = {1'b0, hdr_len};
    end else if (end_close) begin
      end_cur_nxt = end_parent;
      remain_nxt  = remain_parent;
    end else begin
      end_cur_nxt = end_cur_r;
      remain_nxt  = remain_step;
    end
  end

  // values that only matter while their state or flag says so
  always_ff @(posedge i_clk) begin
    etype_hi_r  <= etype_hi_nxt;
    end1_r      <= end1_nxt;
    end2_r      <= end2_nxt;
    end3_r      <= end3_nxt;
    end_cur_r   <= end_cur_nxt;
    remain_r    <= remain_nxt;
    skip_last_r <= skip_last_nxt;
    tag_r       <= tag_nxt;
    len_acc_r   <= len_acc_nxt;
    int_acc_r   <= int_acc_nxt;
    tal_r       <= tal_nxt;
    st_r        <= st_nxt;
    sq_r        <= sq_nxt;
    bits_r      <= bits_nxt;
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  outcome_e outcome;
  logic     result_send;

  assign result_send = (state_r == W_FIN) && i_result_ready;

  always_comb begin
    if (abort_r) outcome = OUT_ABORT;
    else if (overrun_r) outcome = OUT_OVERRUN;
    else if (!pdu_ok_r) outcome = bad_r ? OUT_MALFORMED : OUT_CUT;
    else if (pdu_end_fcs > {2'b00, frame_len_r}) outcome = OUT_CUT;
    else if (bad_r) outcome = OUT_MALFORMED;
    else if (done_r) outcome = OUT_GOOD;
    else outcome = OUT_CUT;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_result.valid <= 1'b0;
    end else begin
      o_result.valid <= result_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_send) begin
      o_result.subscribed <= subscribed_r;
      o_result.sub        <= sub_r;
      o_result.outcome    <= outcome;
      o_result.stnum      <= st_r;
      o_result.sqnum      <= sq_r;
      o_result.tal_ms     <= tal_r;
      o_result.data       <= bits_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid);

  // element ends stay nested inside their parents
  a_nested_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != W_IDLE && level_r == 2'd3) |-> (end3_r <= end2_r && end2_r <= end1_r));

  // the length states see at_end through its registered copy
  a_at_end_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {W_LEN, W_LENX}) |-> (at_end_r == at_end));

  // the kept end follows the level
  a_end_cur :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (level_r != 2'd0) |-> (end_cur_r == ((level_r == 2'd1) ? end1_r : (level_r == 2'd2) ? end2_r : end3_r)));

  // the bytes left run from this offset to the kept end
  a_remain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (level_r != 2'd0) |-> (remain_r == end_cur_r - {2'b00, off_r}));

  // the walk never runs past the element it is in
  a_inside_parent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (consume && level_r != 2'd0 && state_r != W_REST) |-> ({2'b00, off_r} < end_cur));
`endif

endmodule
