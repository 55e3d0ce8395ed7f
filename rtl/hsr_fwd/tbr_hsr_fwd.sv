// =============================================================================
// tbr_hsr_fwd.sv : cut-through forward buffer of one ring direction
// =============================================================================

module tbr_hsr_fwd
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
#(
    parameter  int unsigned DEPTH       = FWD_WORDS,
    parameter  int unsigned FRAME_BYTES = HSR_FRAME_MAX,
    localparam int unsigned ADDR_W      = $clog2(DEPTH),
    localparam int unsigned PTR_W       = ADDR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // settings
    input logic i_enable,
    input logic i_egress_up,

    // ingress stream
    input  rx_word_t         i_word,
    input  rx_end_t          i_end,
    output logic             o_admitted,
    input  hsr_fwd_verdict_t i_verdict,
    output logic             o_end_valid,
    output logic             o_end_forwarded,

    // egress stream
    output logic      o_queued,
    output logic      o_valid,
    output hsr_word_t o_word,
    input  logic      i_ready,

    // status and events
    output logic           [PTR_W-1:0] o_fill,
    output hsr_fwd_count_t             o_count
);

  // a cut frame takes one closing entry past its last full word
  localparam int unsigned FRAME_WORDS = FRAME_BYTES / 4;
  localparam int unsigned ENTRY_MAX = FRAME_WORDS + 1;
  localparam int unsigned WCOUNT_W = $clog2(ENTRY_MAX + 1);
  localparam int unsigned PEND_W = PTR_W + 1;
  localparam int unsigned WORD_W = $bits(hsr_word_t);

  localparam logic [PTR_W-1:0] FILL_LIMIT = PTR_W'(DEPTH - ENTRY_MAX);
  localparam logic [PTR_W-1:0] DEPTH_P = PTR_W'(DEPTH);
  localparam logic [WCOUNT_W-1:0] WORDS_FULL = WCOUNT_W'(FRAME_WORDS);

  localparam hsr_word_t CLOSING_WORD = '{
      sof: 1'b0,
      eof: 1'b1,
      nbytes: 3'd0,
      stomp: 1'b1,
      data: '0
  };

  typedef enum logic [1:0] {
    W_IDLE,
    W_STAGE,
    W_PASS,
    W_SKIP
  } write_state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  // registered inputs
  rx_word_t                        word_r;
  logic                            end_valid_r;
  rx_status_t                      status_r;
  hsr_fwd_verdict_t                verdict_r;
  logic                            up_r;
  logic                            enable_r;

  // writer
  write_state_e                    wstate_r;
  logic             [WCOUNT_W-1:0] wcount_r;
  logic             [   PTR_W-1:0] base_r;
  logic             [   PTR_W-1:0] wr_ptr_r;
  logic                            admitted_r;
  logic             [         1:0] owed_r;
  logic             [         1:0] skip_r;

  // reader
  logic             [   PTR_W-1:0] head_r;
  logic             [   PTR_W-1:0] rd_ptr_r;
  logic                            flight_r;
  logic                            out_valid_r;
  hsr_word_t                       out_word_r;
  logic                            started_r;
  logic             [   PTR_W-1:0] frames_r;

  // status and events
  logic                            queued_r;
  logic             [   PTR_W-1:0] fill_r;
  logic             [  PEND_W-1:0] pend_r;
  logic                            forwarded_r;
  logic                            not_admitted_r;
  logic                            oversize_r;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r.valid    <= 1'b0;
      end_valid_r     <= 1'b0;
      verdict_r.valid <= 1'b0;
      up_r            <= 1'b0;
      enable_r        <= 1'b0;
    end else begin
      word_r.valid    <= i_word.valid;
      end_valid_r     <= i_end.valid;
      verdict_r.valid <= i_verdict.valid;
      up_r            <= i_egress_up;
      enable_r        <= i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r.sof        <= i_word.sof;
    word_r.eof        <= i_word.eof;
    word_r.nbytes     <= i_word.nbytes;
    word_r.data       <= i_word.data;
    status_r          <= i_end.status;
    verdict_r.forward <= i_verdict.forward;
    verdict_r.refused <= i_verdict.refused;
    verdict_r.dup     <= i_verdict.dup;
  end

  // ===========================================================================
  // Action cycle: flush, transfer and verdict
  // ===========================================================================

  logic w_valid;
  logic w_sof;
  logic w_eof;
  logic flush;
  logic bad;
  logic pop;
  logic pop_sof;
  logic pop_eof;

  assign w_valid = word_r.valid;
  assign w_sof   = w_valid && word_r.sof;
  assign w_eof   = w_valid && word_r.eof;
  assign flush   = !up_r;
  assign bad     = status_r != '0;
  assign pop     = out_valid_r && i_ready;
  assign pop_sof = pop && out_word_r.sof;
  assign pop_eof = pop && out_word_r.eof;

  // the verdict of the current frame comes once those owed to earlier frames
  // have passed; a sof word is never its own frame's verdict cycle
  logic verdict_mine;
  logic pass_now;
  logic held_now;
  logic discard;

  assign verdict_mine = verdict_r.valid && (skip_r == '0) && (wstate_r == W_STAGE) && !w_sof;
  assign pass_now = (wstate_r == W_PASS) || (verdict_mine && verdict_r.forward);
  assign held_now = pass_now || ((wstate_r == W_STAGE) && !verdict_mine);
  assign discard = verdict_mine && !verdict_r.forward && !flush;

  // a frame is started once its sof word was taken, this cycle included
  logic head_is_cur;
  logic started_now;

  assign head_is_cur = (frames_r == '0) && (wstate_r == W_PASS);
  assign started_now = head_is_cur && (started_r || pop_sof);

  // ===========================================================================
  // Action cycle: admission and word placement
  // ===========================================================================

  logic admit;
  logic cut;
  logic held_word;
  logic keep_end;
  logic complete;
  logic drop_cur;
  logic kill_cur;
  logic ram_write;

  assign admit = w_sof && (fill_r <= FILL_LIMIT) && up_r && enable_r;
  assign held_word = w_valid && !w_sof && held_now && !flush;
  assign cut = held_word && (wcount_r == WORDS_FULL);

  // a released frame keeps a bad end or a cut only when it has started
  assign keep_end = pass_now && (started_now || (!cut && !bad));
  assign complete = held_word && (cut || w_eof) && keep_end;
  assign drop_cur = (held_word && (cut || w_eof) && !keep_end) || (admit && w_eof);
  assign kill_cur = drop_cur && head_is_cur;

  // the word goes into the RAM even when the frame is dropped in this cycle,
  // so the write enable does not wait for the transfer
  assign ram_write = (admit && !w_eof) || held_word;

  hsr_word_t wr_word;

  always_comb begin
    if (cut) begin
      wr_word = CLOSING_WORD;
    end else begin
      wr_word = '{
          sof: word_r.sof,
          eof: word_r.eof,
          nbytes: word_r.nbytes,
          stomp: word_r.eof && bad,
          data: word_r.data
      };
    end
  end

  // ===========================================================================
  // Writer next state
  // ===========================================================================

  write_state_e                wstate_nxt;
  logic         [WCOUNT_W-1:0] wcount_nxt;
  logic         [   PTR_W-1:0] base_nxt;
  logic         [   PTR_W-1:0] wr_nxt;
  logic         [   PTR_W-1:0] wr_inc;

  assign wr_inc = wr_ptr_r + 1'b1;

  always_comb begin
    wstate_nxt = wstate_r;
    wcount_nxt = wcount_r;
    base_nxt   = base_r;
    wr_nxt     = wr_ptr_r;

    if (w_sof) begin
      // frame start
      if (w_eof) wstate_nxt = W_IDLE;
      else if (admit) wstate_nxt = W_STAGE;
      else wstate_nxt = W_SKIP;
      wcount_nxt = WCOUNT_W'(admit && !w_eof);
      base_nxt   = wr_ptr_r;
      if (admit && !w_eof) wr_nxt = wr_inc;
    end else begin
      // verdict, then the word
      if (verdict_mine) wstate_nxt = verdict_r.forward ? W_PASS : W_SKIP;
      if (w_valid && (wstate_r != W_IDLE)) begin
        if (w_eof) wstate_nxt = W_IDLE;
        else if (cut) wstate_nxt = W_SKIP;
      end

      if (held_word) wcount_nxt = wcount_r + 1'b1;

      if (discard || drop_cur) begin
        wr_nxt = base_r;
      end else if (complete) begin
        wr_nxt   = wr_inc;
        base_nxt = wr_inc;
      end else if (held_word) begin
        wr_nxt = wr_inc;
      end
    end

    // egress down
    if (flush) begin
      if ((wstate_nxt == W_STAGE) || (wstate_nxt == W_PASS)) wstate_nxt = W_SKIP;
      base_nxt = base_r;
      wr_nxt   = base_r;
    end
  end

  // verdicts owed to frames seen so far, and those to skip before this one
  logic [1:0] owed_nxt;
  logic [1:0] skip_nxt;

  assign owed_nxt = owed_r + 2'(w_sof) - 2'(verdict_r.valid);

  always_comb begin
    skip_nxt = skip_r;
    if (w_sof) skip_nxt = owed_r - 2'(verdict_r.valid);
    else if (verdict_r.valid && (skip_r != '0)) skip_nxt = skip_r - 1'b1;
  end

  // ===========================================================================
  // RAM port: the write first, a read in any other cycle
  // ===========================================================================

  logic [ PTR_W-1:0] vis_ptr;
  logic              launch;
  logic              ram_en;
  logic [ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_rdata;

  assign vis_ptr  = (wstate_r == W_PASS) ? wr_ptr_r : base_r;
  assign launch   = !w_valid && !out_valid_r && !flight_r && (rd_ptr_r != vis_ptr);
  assign ram_en   = ram_write || launch;
  assign ram_addr = ram_write ? wr_ptr_r[ADDR_W-1:0] : rd_ptr_r[ADDR_W-1:0];

  tbr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_write),
      .i_addr (ram_addr),
      .i_wdata(wr_word),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Reader next state
  // ===========================================================================

  // The transfer and the drop decision depend on i_ready late in the cycle,
  // so each sum below is formed from registers and only selected by them.
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] head_inc;
  logic [PTR_W-1:0] rd_nxt;
  logic [PTR_W-1:0] frames_nxt;
  logic [PTR_W-1:0] frames_inc;
  logic [PTR_W-1:0] frames_dec;

  assign head_inc   = head_r + 1'b1;
  assign frames_inc = frames_r + 1'b1;
  assign frames_dec = frames_r - 1'b1;

  always_comb begin
    head_nxt = pop ? head_inc : head_r;
    rd_nxt   = rd_ptr_r + PTR_W'(launch);

    case ({
      complete, pop_eof
    })
      2'b10:   frames_nxt = frames_inc;
      2'b01:   frames_nxt = frames_dec;
      default: frames_nxt = frames_r;
    endcase

    // a dropped frame that was not started can have its sof word read
    if (kill_cur) rd_nxt = base_r;

    if (flush) begin
      head_nxt   = base_r;
      rd_nxt     = base_r;
      frames_nxt = '0;
    end
  end

  // ===========================================================================
  // Fill
  // ===========================================================================

  logic             advance;
  logic [PTR_W-1:0] fill_nxt;
  logic [PTR_W-1:0] fill_inc;
  logic [PTR_W-1:0] fill_dec;
  logic [PTR_W-1:0] base_fill;
  logic [PTR_W-1:0] base_fill_dec;

  assign advance       = ram_write && !drop_cur;
  assign fill_inc      = fill_r + 1'b1;
  assign fill_dec      = fill_r - 1'b1;
  assign base_fill     = base_r - head_r;
  assign base_fill_dec = base_r + ~head_r;

  always_comb begin
    if (flush) fill_nxt = '0;
    else if (drop_cur || discard) fill_nxt = pop ? base_fill_dec : base_fill;
    else if (advance) fill_nxt = pop ? fill_r : fill_inc;
    else fill_nxt = pop ? fill_dec : fill_r;
  end

  // ===========================================================================
  // Drop events
  // ===========================================================================

  // the drops of one cycle join the pending count in the next
  logic              cur_held;
  logic [PEND_W-1:0] flush_drops;
  logic [PEND_W-1:0] flush_drops_dec;
  logic [PEND_W-1:0] drops_nxt;
  logic [PEND_W-1:0] drops_r;
  logic [PEND_W-1:0] pend_nxt;

  assign cur_held        = (wstate_r == W_STAGE) || (wstate_r == W_PASS);
  assign flush_drops     = PEND_W'(frames_r) + PEND_W'(cur_held);
  assign flush_drops_dec = flush_drops - 1'b1;

  always_comb begin
    if (!flush) drops_nxt = PEND_W'(drop_cur);
    else if (pop_eof) drops_nxt = flush_drops_dec;
    else drops_nxt = flush_drops;
  end

  assign pend_nxt = pend_r - PEND_W'(pend_r != '0) + drops_r;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wstate_r       <= W_IDLE;
      wcount_r       <= '0;
      base_r         <= '0;
      wr_ptr_r       <= '0;
      admitted_r     <= 1'b0;
      owed_r         <= '0;
      skip_r         <= '0;
      head_r         <= '0;
      rd_ptr_r       <= '0;
      flight_r       <= 1'b0;
      out_valid_r    <= 1'b0;
      started_r      <= 1'b0;
      frames_r       <= '0;
      queued_r       <= 1'b0;
      fill_r         <= '0;
      pend_r         <= '0;
      drops_r        <= '0;
      forwarded_r    <= 1'b0;
      not_admitted_r <= 1'b0;
      oversize_r     <= 1'b0;
    end else begin
      wstate_r <= wstate_nxt;
      wcount_r <= wcount_nxt;
      base_r   <= base_nxt;
      wr_ptr_r <= wr_nxt;
      owed_r   <= owed_nxt;
      skip_r   <= skip_nxt;
      head_r   <= head_nxt;
      rd_ptr_r <= rd_nxt;
      frames_r <= frames_nxt;
      if (w_sof) admitted_r <= admit;

      flight_r <= launch && !flush;

      if (flush || kill_cur) out_valid_r <= 1'b0;
      else if (flight_r) out_valid_r <= 1'b1;
      else if (pop) out_valid_r <= 1'b0;

      if (flush) started_r <= 1'b0;
      else if (pop_eof) started_r <= 1'b0;
      else if (pop_sof) started_r <= 1'b1;

      queued_r       <= (frames_nxt != '0) || (wstate_nxt == W_PASS);
      fill_r         <= fill_nxt;
      pend_r         <= pend_nxt;
      drops_r        <= drops_nxt;

      forwarded_r    <= pop_eof && !out_word_r.stomp;
      not_admitted_r <= verdict_r.valid && verdict_r.refused;
      oversize_r     <= held_word && (cut || (w_eof && status_r.oversize));
    end
  end

  always_ff @(posedge i_clk) begin
    if (flight_r) out_word_r <= hsr_word_t'(ram_rdata);
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_admitted = w_sof ? admit : admitted_r;
  assign o_end_valid = end_valid_r;
  assign o_end_forwarded = end_valid_r && complete && !cut && !bad;
  assign o_queued = queued_r;
  assign o_valid = out_valid_r;
  assign o_word = out_word_r;
  assign o_fill = fill_r;

  // pending drops leave one per cycle
  assign o_count = '{
          forwarded: forwarded_r,
          not_admitted: not_admitted_r,
          dropped: pend_r != '0,
          oversize_cut: oversize_r
      };

  // the duplicate flag and the verdict's other fields serve counting elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{verdict_r.dup, i_end.length, i_end.trailer, i_end.src, i_end.ts};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [PTR_W-1:0] held_words;
  logic [PTR_W-1:0] frame_words;
  logic [PTR_W-1:0] read_span;
  logic [PTR_W-1:0] vis_span;
  logic [PTR_W-1:0] base_span;

  assign held_words  = wr_ptr_r - head_r;
  assign frame_words = wr_ptr_r - base_r;
  assign read_span   = rd_ptr_r - head_r;
  assign vis_span    = vis_ptr - head_r;
  assign base_span   = base_r - head_r;

  // buffer bounds
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_words <= DEPTH_P);

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_write |-> held_words < DEPTH_P);

  a_frame_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_words <= PTR_W'(ENTRY_MAX));

  a_fill_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r == held_words);

  // pointer order: head, read, visible end, write
  // head passes base only while port Q reads the frame being written
  a_base_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      base_span <= held_words || (head_is_cur && (head_r - base_r) <= frame_words));

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_span <= vis_span);

  a_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cur_held |-> base_r == wr_ptr_r);

  a_read_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> read_span < vis_span);

  // one word at most between the RAM and the output
  a_one_word_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(flight_r && out_valid_r));

  a_read_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_span == PTR_W'(flight_r) + PTR_W'(out_valid_r));

  // frames leave whole and in order
  a_sof_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_sof |-> !started_r);

  a_word_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && !out_word_r.sof |-> started_r);

  a_started_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && started_r && up_r |=> o_valid && $stable(
      o_word
  ));

  a_valid_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_queued);

  a_empty_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames_r != '0 |-> base_span != '0);

  a_stomp_only_on_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && (o_word.stomp || o_word.nbytes == '0) |-> o_word.eof);

  a_empty_only_stomped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_word.nbytes == '0 |-> o_word.stomp);

  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r <= PEND_W'(DEPTH + 2));

  // ingress stream and verdict rules
  a_sof_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_sof |-> wstate_r == W_IDLE);

  a_end_with_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_valid_r == w_eof);

  a_verdict_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdict_r.valid |-> owed_r != '0);

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= 2'd2);

  a_forward_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      verdict_r.valid && verdict_r.forward && skip_r == '0 |-> admitted_r);

  // ---------------------------------------------------------------------------
  // Every frame against the frame rules (proof hsr_fwd_order)
  // ---------------------------------------------------------------------------

  // The checker follows each received frame by the rules of the frame ends,
  // keeps the frames released whole in order, and notes for every entry the
  // frame, the place and the word it must leave as. Port Q must then take
  // exactly those frames, in order, whole and as received.
  localparam int unsigned SERIAL_W = 16;

  typedef enum logic [1:0] {
    SPEC_NONE,
    SPEC_STAGED,
    SPEC_RELEASED
  } spec_e;

  spec_e                    spec_cur_r;
  logic      [SERIAL_W-1:0] spec_serial_r;
  logic      [WCOUNT_W-1:0] spec_words_r;
  logic      [SERIAL_W-1:0] spec_whole_q         [DEPTH];
  logic      [   PTR_W-1:0] spec_whole_head_r;
  logic      [   PTR_W-1:0] spec_whole_tail_r;
  logic                     spec_taking_r;
  logic      [SERIAL_W-1:0] spec_taking_serial_r;
  logic      [WCOUNT_W-1:0] spec_taking_index_r;
  logic      [SERIAL_W-1:0] entry_serial         [DEPTH];
  logic      [WCOUNT_W-1:0] entry_index          [DEPTH];
  hsr_word_t                entry_word           [DEPTH];

  logic                     spec_whole_any;
  logic                     spec_next_valid;
  logic      [SERIAL_W-1:0] spec_next_serial;
  logic      [SERIAL_W-1:0] head_serial;
  logic      [WCOUNT_W-1:0] head_index;
  hsr_word_t                head_word;
  spec_e                    spec_after_verdict;
  logic                     spec_held;
  logic                     spec_cut;
  logic                     spec_end;
  logic                     spec_started;
  logic                     spec_whole_end;

  assign spec_whole_any = (spec_whole_tail_r != spec_whole_head_r);
  assign spec_next_valid = spec_whole_any || (spec_cur_r == SPEC_RELEASED);
  assign spec_next_serial = spec_whole_any ? spec_whole_q[spec_whole_head_r[ADDR_W-1:0]] :
                                             spec_serial_r;
  assign head_serial = entry_serial[head_r[ADDR_W-1:0]];
  assign head_index = entry_index[head_r[ADDR_W-1:0]];
  assign head_word = entry_word[head_r[ADDR_W-1:0]];

  // the verdict first, then the word; the transfer of this cycle counts
  always_comb begin
    spec_after_verdict = spec_cur_r;
    if ((spec_cur_r == SPEC_STAGED) && verdict_r.valid && (skip_r == '0) && !w_sof) begin
      spec_after_verdict = verdict_r.forward ? SPEC_RELEASED : SPEC_NONE;
    end
  end

  assign spec_held = w_valid && !w_sof && !flush && (spec_after_verdict != SPEC_NONE);
  assign spec_cut = spec_held && (spec_words_r == WCOUNT_W'(FRAME_WORDS));
  assign spec_end = spec_held && (spec_cut || w_eof);
  assign spec_started   = (spec_taking_r && (spec_taking_serial_r == spec_serial_r)) ||
                          (pop_sof && (head_serial == spec_serial_r));
  assign spec_whole_end = spec_end && (spec_after_verdict == SPEC_RELEASED) &&
                          (spec_started || (!spec_cut && !bad));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_cur_r        <= SPEC_NONE;
      spec_serial_r     <= '0;
      spec_words_r      <= '0;
      spec_whole_head_r <= '0;
      spec_whole_tail_r <= '0;
      spec_taking_r     <= 1'b0;
    end else begin
      // port Q
      if (pop_sof) begin
        spec_taking_serial_r <= head_serial;
        spec_taking_index_r  <= WCOUNT_W'(1);
      end else if (pop) begin
        spec_taking_index_r <= spec_taking_index_r + 1'b1;
      end
      if (pop) spec_taking_r <= !out_word_r.eof;
      if (pop_eof && spec_whole_any) spec_whole_head_r <= spec_whole_head_r + 1'b1;

      // the frame being received
      if (w_sof) begin
        spec_cur_r    <= (admit && !w_eof) ? SPEC_STAGED : SPEC_NONE;
        spec_serial_r <= spec_serial_r + 1'b1;
        spec_words_r  <= WCOUNT_W'(1);
      end else if (spec_end) begin
        spec_cur_r <= SPEC_NONE;
      end else begin
        spec_cur_r <= spec_after_verdict;
        if (spec_held) spec_words_r <= spec_words_r + 1'b1;
      end
      if (spec_whole_end) begin
        spec_whole_q[spec_whole_tail_r[ADDR_W-1:0]] <= spec_serial_r;
        spec_whole_tail_r <= spec_whole_tail_r + 1'b1;
      end

      // a flush drops every frame after this cycle's transfer
      if (flush) begin
        spec_cur_r        <= SPEC_NONE;
        spec_taking_r     <= 1'b0;
        spec_whole_head_r <= '0;
        spec_whole_tail_r <= '0;
      end
    end
  end

  // each entry as it must leave: the word received, stomped at a bad end, or
  // the closing word of a cut
  always_ff @(posedge i_clk) begin
    if (admit && !w_eof) begin
      entry_serial[wr_ptr_r[ADDR_W-1:0]] <= spec_serial_r + 1'b1;
      entry_index[wr_ptr_r[ADDR_W-1:0]] <= '0;
      entry_word[wr_ptr_r[ADDR_W-1:0]] <= '{
          sof: 1'b1,
          eof: 1'b0,
          nbytes: word_r.nbytes,
          stomp: 1'b0,
          data: word_r.data
      };
    end else if (spec_held) begin
      entry_serial[wr_ptr_r[ADDR_W-1:0]] <= spec_serial_r;
      entry_index[wr_ptr_r[ADDR_W-1:0]] <= spec_words_r;
      entry_word[wr_ptr_r[ADDR_W-1:0]] <= spec_cut ? CLOSING_WORD : '{
          sof: 1'b0,
          eof: word_r.eof,
          nbytes: word_r.nbytes,
          stomp: word_r.eof && bad,
          data: word_r.data
      };
    end
  end

  // an offered word is the next word of the frame being taken, or the sof
  // word of the oldest frame released and not yet taken
  a_spec_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_word == head_word) &&
      (spec_taking_r ? ((head_serial == spec_taking_serial_r) &&
                        (head_index == spec_taking_index_r)) :
                       (spec_next_valid && (head_serial == spec_next_serial) &&
                        (head_index == '0))));

  a_spec_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spec_next_valid |-> o_queued);

  a_spec_end_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_valid |-> o_end_forwarded == (spec_whole_end && !spec_cut && !bad));

  initial begin
    assert (FRAME_BYTES % 4 == 0 && DEPTH == 2 ** ADDR_W && DEPTH >= 2 * ENTRY_MAX)
    else $error("tbr_hsr_fwd: FRAME_BYTES %0d or DEPTH %0d out of range", FRAME_BYTES, DEPTH);
  end
`endif

endmodule
