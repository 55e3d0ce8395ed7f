// =============================================================================
// hsr_fwd_fv.sv : proof harness of the forward buffer's frame order
// =============================================================================

// tbr_hsr_fwd runs at a buffer of 8 entries and frames of at most 12 bytes (3
// words), so a frame of 4 words or more is cut. The receive stream, the
// frame-end status, the verdicts, the enables and ready are free within the
// input rules of the unit: a sof word only between frames, nbytes 4 before
// the eof word and 0 only with an abort, the end record with every eof word,
// verdicts only while owed and at most two owed. Every verdict field is free,
// forward included.
//
// One frame is chosen freely at its sof word. Bits [31:30] of every word mark
// it: 2'b11 on every frame before it, 2'b10 on the chosen one, 2'b01 on every
// frame after it. The closing word of a cut frame carries 2'b00. The rest of
// each word is zero but for two free bits, which tell the words of a frame
// apart; the unit moves every data bit alike. The harness follows the chosen
// frame by the rules of the specification (admission from o_admitted,
// verdicts in frame order, release, end, cut, drop, flush) and checks the
// egress stream against it:
//   * a word of the chosen frame is offered only while the frame is released
//     and neither discarded, dropped nor flushed;
//   * once its sof word has been taken, every word offered up to its eof word
//     is its next word as received, with sof only on the first word, eof on
//     its last, stomp only on the eof of a bad or cut frame, and the closing
//     word after the last whole word of a cut frame;
//   * no word of an earlier frame follows its sof word, no word of a later
//     frame is offered while it is held for port Q, and none of its words
//     follows its eof word;
//   * o_queued is high while it is held for port Q, and o_end_forwarded
//     matches the specification at its end.
// Since every frame can be the chosen one, this covers every frame.
module hsr_fwd_fv
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
(
    input logic             clk,
    input logic             word_valid,
    input logic             word_sof,
    input logic             word_eof,
    input logic       [2:0] word_nbytes,
    input logic       [1:0] word_data,
    input rx_status_t       status,
    input logic             verdict_valid,
    input logic             verdict_forward,
    input logic             verdict_refused,
    input logic             verdict_dup,
    input logic             egress_up,
    input logic             enable,
    input logic             ready,
    input logic             pick
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned FRAME_BYTES = 12;
  localparam int unsigned FRAME_WORDS = FRAME_BYTES / 4;
  localparam int unsigned REC_N = FRAME_WORDS + 1;
  localparam int unsigned IDX_W = $clog2(REC_N + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;

  localparam logic [1:0] MARK_BEFORE = 2'b11;
  localparam logic [1:0] MARK_CHOSEN = 2'b10;
  localparam logic [1:0] MARK_AFTER = 2'b01;

  localparam hsr_word_t CLOSING_WORD = '{
      sof: 1'b0,
      eof: 1'b1,
      nbytes: 3'd0,
      stomp: 1'b1,
      data: '0
  };

  typedef enum logic [1:0] {
    PH_BEFORE,
    PH_IN,
    PH_AFTER
  } phase_e;

  typedef enum logic [2:0] {
    F_NONE,
    F_STAGED,
    F_RELEASED,
    F_COMPLETE,
    F_GONE
  } fate_e;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // ===========================================================================
  // Action cycle: the inputs one cycle later, as the unit decides on them
  // ===========================================================================

  // every harness state below is taken in the action cycle; the state that
  // the input rules need is formed from it and the inputs in flight
  logic        act_valid = 1'b0;
  logic        act_sof;
  logic        act_eof;
  logic [ 2:0] act_nbytes;
  logic [31:0] act_data;
  logic        act_bad;
  logic        act_verdict = 1'b0;
  logic        act_forward;
  logic        act_up = 1'b0;
  logic        act_chosen_sof;
  logic        act_sof_word;

  assign act_sof_word   = act_valid && act_sof;
  assign act_chosen_sof = act_sof_word && (act_data[31:30] == MARK_CHOSEN);

  // ===========================================================================
  // Receive stream and verdicts
  // ===========================================================================

  phase_e                 phase_r = PH_BEFORE;
  phase_e                 phase_in;
  logic                   in_frame_r = 1'b0;
  logic                   in_frame_in;
  logic             [1:0] owed_r = '0;
  logic             [2:0] owed_in;
  logic                   chosen_sof;
  logic             [1:0] mark;

  rx_word_t               word;
  rx_end_t                word_end;
  hsr_fwd_verdict_t       verdict;

  // the state after the word and verdict in flight
  always_comb begin
    in_frame_in = in_frame_r;
    phase_in    = phase_r;
    if (act_valid) begin
      if (act_sof) in_frame_in = !act_eof;
      else if (act_eof) in_frame_in = 1'b0;
    end
    if (act_chosen_sof) phase_in = act_eof ? PH_AFTER : PH_IN;
    else if ((phase_r == PH_IN) && act_valid && act_eof) phase_in = PH_AFTER;
  end

  assign owed_in    = 3'(owed_r) + 3'(act_sof_word) - 3'(act_verdict);
  assign chosen_sof = word_valid && word_sof && pick && (phase_in == PH_BEFORE);

  always_comb begin
    if (chosen_sof || (phase_in == PH_IN)) mark = MARK_CHOSEN;
    else if (phase_in == PH_AFTER) mark = MARK_AFTER;
    else mark = MARK_BEFORE;
  end

  always_comb begin
    word            = '0;
    word.valid      = word_valid;
    word.sof        = word_sof;
    word.eof        = word_eof;
    word.nbytes     = word_nbytes;
    word.data       = {mark, 28'd0, word_data};

    word_end        = '0;
    word_end.valid  = word_valid && word_eof;
    word_end.status = status;

    verdict         = '0;
    verdict.valid   = verdict_valid;
    verdict.forward = verdict_forward;
    verdict.refused = verdict_refused;
    verdict.dup     = verdict_dup;
  end

  always_ff @(posedge clk) begin
    act_valid   <= word_valid;
    act_sof     <= word_sof;
    act_eof     <= word_eof;
    act_nbytes  <= word_nbytes;
    act_data    <= word.data;
    act_bad     <= (status != '0);
    act_verdict <= verdict_valid;
    act_forward <= verdict_forward;
    act_up      <= egress_up;
    in_frame_r  <= in_frame_in;
    phase_r     <= phase_in;
    owed_r      <= 2'(owed_in);
  end

  // input rules of the unit; the unit ignores its inputs during the reset
  always_comb begin
    if (init) assume (!word_valid && !verdict_valid && !egress_up);
    if (word_valid && word_sof) assume (!in_frame_in);
    if (word_valid && !word_eof) assume (word_nbytes == 3'd4);
    if (word_valid && word_eof)
      assume ((word_nbytes <= 3'd4) && ((word_nbytes != '0) || status.abort));
    if (verdict_valid) assume (owed_in != '0);
    assume ((owed_in + 3'(word_valid && word_sof) - 3'(verdict_valid)) <= 3'd2);
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                       admitted;
  logic                       end_valid;
  logic                       end_forwarded;
  logic                       queued;
  logic                       out_valid;
  hsr_word_t                  out_word;
  logic           [PTR_W-1:0] fill;
  hsr_fwd_count_t             count;

  tbr_hsr_fwd #(
      .DEPTH      (DEPTH),
      .FRAME_BYTES(FRAME_BYTES)
  ) u_fwd (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_enable       (enable),
      .i_egress_up    (egress_up),
      .i_word         (word),
      .i_end          (word_end),
      .o_admitted     (admitted),
      .i_verdict      (verdict),
      .o_end_valid    (end_valid),
      .o_end_forwarded(end_forwarded),
      .o_queued       (queued),
      .o_valid        (out_valid),
      .o_word         (out_word),
      .i_ready        (ready),
      .o_fill         (fill),
      .o_count        (count)
  );

  logic flush;
  logic chosen_first;
  logic chosen_next;

  assign flush        = !act_up;
  assign chosen_first = act_chosen_sof;

  // ===========================================================================
  // Verdicts owed, and the chosen frame's place among them
  // ===========================================================================

  logic       chosen_owed_r = 1'b0;
  logic [1:0] chosen_ahead_r;
  logic       chosen_verdict;

  assign chosen_verdict = act_verdict && chosen_owed_r && (chosen_ahead_r == '0);

  always_ff @(posedge clk) begin
    if (chosen_first) begin
      chosen_owed_r  <= 1'b1;
      chosen_ahead_r <= owed_r - 2'(act_verdict);
    end else if (act_verdict && chosen_owed_r) begin
      if (chosen_ahead_r == '0) chosen_owed_r <= 1'b0;
      else chosen_ahead_r <= chosen_ahead_r - 1'b1;
    end
  end

  // ===========================================================================
  // Reference: the chosen frame by the rules of the specification
  // ===========================================================================

  fate_e                 fate_r = F_NONE;
  fate_e                 fate_nxt;
  logic                  open_r = 1'b0;
  logic      [IDX_W-1:0] written_r = '0;
  hsr_word_t [REC_N-1:0] rec_r;
  logic                  started_r = 1'b0;
  logic                  done_r = 1'b0;
  logic      [IDX_W-1:0] taken_r = '0;
  logic                  out_open_r = 1'b0;

  logic                  pop;
  logic      [      1:0] out_mark;
  logic                  live;
  logic                  pending;
  logic                  in_chosen;
  logic                  chosen_sof_taken;
  logic                  started_now;
  logic                  cut_now;
  logic                  end_now;

  assign pop              = rst_n && out_valid && ready;
  assign out_mark         = out_word.data[31:30];
  assign live             = (fate_r == F_RELEASED) || (fate_r == F_COMPLETE);
  assign pending          = (live || (fate_r == F_STAGED)) && !done_r;
  assign in_chosen        = started_r && !done_r && live;
  assign chosen_sof_taken = pop && !in_chosen && out_word.sof && (out_mark == MARK_CHOSEN);
  assign started_now      = started_r || chosen_sof_taken;

  // a later word of the chosen frame, up to its end or cut
  assign chosen_next      = act_valid && !act_sof && open_r;
  assign cut_now          = chosen_next && (written_r == IDX_W'(FRAME_WORDS));
  assign end_now          = chosen_next && act_eof && !cut_now;

  always_comb begin
    fate_nxt = fate_r;
    if (chosen_first) begin
      // a frame of one word ends staged
      fate_nxt = (admitted && !act_eof) ? F_STAGED : F_GONE;
    end else if ((fate_r != F_NONE) && (fate_r != F_GONE)) begin
      // the verdict first, then the word
      if (chosen_verdict && (fate_r == F_STAGED)) begin
        fate_nxt = act_forward ? F_RELEASED : F_GONE;
      end
      if (cut_now || end_now) begin
        if ((fate_nxt == F_RELEASED) && (started_now || (end_now && !act_bad))) begin
          fate_nxt = F_COMPLETE;
        end else if (fate_nxt != F_COMPLETE) begin
          fate_nxt = F_GONE;
        end
      end
      if (flush) fate_nxt = F_GONE;
    end
  end

  always_ff @(posedge clk) begin
    fate_r <= fate_nxt;

    // words of the chosen frame as they must leave
    if (chosen_first) begin
      open_r <= !act_eof;
      written_r <= IDX_W'(1);
      rec_r[0] <= '{
          sof: 1'b1,
          eof: act_eof,
          nbytes: act_nbytes,
          stomp: act_eof && act_bad,
          data: act_data
      };
    end else if (cut_now) begin
      open_r             <= 1'b0;
      written_r          <= written_r + 1'b1;
      rec_r[FRAME_WORDS] <= CLOSING_WORD;
    end else if (chosen_next) begin
      open_r <= !act_eof;
      written_r <= written_r + 1'b1;
      rec_r[written_r] <= '{
          sof: 1'b0,
          eof: act_eof,
          nbytes: act_nbytes,
          stomp: act_eof && act_bad,
          data: act_data
      };
    end

    // words of the chosen frame taken by port Q
    if (chosen_sof_taken) begin
      started_r <= 1'b1;
      taken_r   <= IDX_W'(1);
      done_r    <= out_word.eof;
    end else if (pop && in_chosen) begin
      taken_r <= taken_r + 1'b1;
      done_r  <= out_word.eof;
    end

    // any frame open on the egress stream; a flush cuts it
    if (pop) out_open_r <= !out_word.eof;
    if (flush) out_open_r <= 1'b0;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic offered_ok;
  logic first_ok;
  logic next_ok;
  logic earlier_ok;
  logic later_ok;
  logic framing_ok;
  logic queued_ok;
  logic end_ok;

  // only a released frame is offered, and only while it is held
  assign offered_ok = !(out_valid && (out_mark == MARK_CHOSEN) && !in_chosen) || live;

  // its sof word once, as received
  assign first_ok = !(out_valid && (out_mark == MARK_CHOSEN) && !in_chosen) ||
      (!started_r && (out_word == rec_r[0]));

  // then each word in turn, once it has been received, up to its eof word
  assign next_ok = !(out_valid && in_chosen) ||
      ((taken_r < written_r) && (out_word == rec_r[taken_r]));

  // no earlier frame after it, no later frame while it is held
  assign earlier_ok = !(out_valid && !in_chosen && (out_mark == MARK_BEFORE)) || !started_r;
  assign later_ok = !(out_valid && !in_chosen && (out_mark == MARK_AFTER)) || !pending;

  // a sof word only between frames, any other word only inside one
  assign framing_ok = !pop || (out_word.sof != out_open_r);

  // the reader keeps a held frame queued
  assign queued_ok = !(live && !done_r) || queued;

  // counted as forwarded exactly when it ends whole, good and released
  assign end_ok = !(act_valid && act_eof && (act_data[31:30] == MARK_CHOSEN)) ||
      (end_forwarded == ((fate_nxt == F_COMPLETE) && end_now && !act_bad));

  always_comb begin
    if (rst_n) begin
      assert (offered_ok);
      assert (first_ok);
      assert (next_ok);
      assert (earlier_ok);
      assert (later_ok);
      assert (framing_ok);
      assert (queued_ok);
      assert (end_ok);
    end
  end

  // ===========================================================================
  // Inductive invariants: the buffer against the reference
  // ===========================================================================

  // They reach into the unit by hierarchical names. The chosen frame's first
  // entry and the entries of earlier frames still held are noted when it
  // arrives.
  localparam int unsigned ADDR_W = PTR_W - 1;

  // writer states of the unit
  localparam logic [1:0] W_IDLE = 2'd0;
  localparam logic [1:0] W_STAGE = 2'd1;
  localparam logic [1:0] W_PASS = 2'd2;
  localparam logic [1:0] W_SKIP = 2'd3;

  logic [PTR_W-1:0] chosen_base_r;
  logic [PTR_W-1:0] before_left_r = '0;

  always_ff @(posedge clk) begin
    if (chosen_first) begin
      chosen_base_r <= u_fwd.wr_ptr_r;
      before_left_r <= flush ? '0 : u_fwd.wr_ptr_r - u_fwd.head_r - PTR_W'(pop);
    end else if (flush) begin
      before_left_r <= '0;
    end else if (pop && (before_left_r != '0)) begin
      before_left_r <= before_left_r - 1'b1;
    end
  end

  logic      [PTR_W-1:0] held;
  logic      [PTR_W-1:0] frame_span;
  logic      [PTR_W-1:0] read_span;
  logic      [PTR_W-1:0] vis_span;
  logic      [PTR_W-1:0] base_span;
  logic                  cur_held;
  logic                  head_is_cur;
  logic                  kept;
  logic      [PTR_W-1:0] kept_len;
  hsr_word_t             head_entry;

  assign held        = u_fwd.wr_ptr_r - u_fwd.head_r;
  assign frame_span  = u_fwd.wr_ptr_r - u_fwd.base_r;
  assign read_span   = u_fwd.rd_ptr_r - u_fwd.head_r;
  assign vis_span    = u_fwd.vis_ptr - u_fwd.head_r;
  assign base_span   = u_fwd.base_r - u_fwd.head_r;
  assign cur_held    = (u_fwd.wstate_r == W_STAGE) || (u_fwd.wstate_r == W_PASS);
  assign head_is_cur = (u_fwd.frames_r == '0) && (u_fwd.wstate_r == W_PASS);
  assign kept        = ((fate_r == F_STAGED) || live) && !done_r;
  assign kept_len    = kept ? PTR_W'(written_r - taken_r) : '0;
  assign head_entry  = hsr_word_t'(u_fwd.u_ram.g_flop.mem_r[u_fwd.head_r[ADDR_W-1:0]]);

  // inputs in flight and the writer
  logic [8:0] inputs_ok;
  logic [5:0] writer_ok;
  logic [14:0] pointers_ok;
  logic [1:0] reader_ok;
  logic [35:0] chosen_ok;
  logic [REC_N-1:0] rec_ok;

  // the recorded words form one frame, closed once it has ended
  always_comb begin
    for (int i = 0; i < REC_N; i++) begin
      rec_ok[i] = (IDX_W'(i) >= written_r) ||
          ((rec_r[i].sof == (i == 0)) &&
           (rec_r[i].eof == (!open_r && (IDX_W'(i) == (written_r - 1'b1)))) &&
           ((i == FRAME_WORDS) ? (rec_r[i] == CLOSING_WORD) :
                                 (rec_r[i].data[31:30] == MARK_CHOSEN)) &&
           (rec_r[i].eof || ((rec_r[i].nbytes == 3'd4) && !rec_r[i].stomp)) &&
           (rec_r[i].nbytes <= 3'd4) && ((rec_r[i].nbytes != '0) || rec_r[i].stomp));
    end
  end

  assign inputs_ok = {
    (u_fwd.word_r.valid == act_valid),
    (!act_valid || ((u_fwd.word_r.sof == act_sof) && (u_fwd.word_r.eof == act_eof) &&
                    (u_fwd.word_r.nbytes == act_nbytes) && (u_fwd.word_r.data == act_data))),
    (u_fwd.end_valid_r == (act_valid && act_eof)),
    (!(act_valid && act_eof) || ((u_fwd.status_r != '0) == act_bad)),
    (u_fwd.verdict_r.valid == act_verdict),
    (!act_verdict || (u_fwd.verdict_r.forward == act_forward)),
    (u_fwd.up_r == act_up),
    (!act_verdict || (owed_r != '0)),
    (owed_in <= 3'd2)
  };

  assign writer_ok = {
    ((u_fwd.wstate_r != W_IDLE) == in_frame_r),
    (u_fwd.owed_r == owed_r),
    (owed_r <= 2'd2),
    (u_fwd.skip_r <= owed_r),
    (!cur_held || ((PTR_W'(u_fwd.wcount_r) == frame_span) && (frame_span != '0) &&
                     (frame_span <= PTR_W'(FRAME_WORDS)))),
    (PTR_W'(u_fwd.wcount_r) <= PTR_W'(REC_N))
  };

  assign pointers_ok = {
    (held <= PTR_W'(DEPTH)),
    (u_fwd.fill_r == held),
    (frame_span <= PTR_W'(REC_N)),
    ((base_span <= held) || (head_is_cur && ((u_fwd.head_r - u_fwd.base_r) <= frame_span))),
    (read_span <= vis_span),
    (vis_span <= held),
    (read_span == PTR_W'(u_fwd.flight_r) + PTR_W'(u_fwd.out_valid_r)),
    (cur_held || (u_fwd.base_r == u_fwd.wr_ptr_r)),
    ((u_fwd.frames_r == '0) || (base_span != '0)),
    (u_fwd.queued_r == ((u_fwd.frames_r != '0) || (u_fwd.wstate_r == W_PASS))),
    (u_fwd.started_r == out_open_r),
    (u_fwd.frames_r <= PTR_W'(DEPTH)),
    (!u_fwd.started_r || (u_fwd.frames_r != '0) || (u_fwd.wstate_r == W_PASS)),
    ((u_fwd.frames_r != '0) || (u_fwd.started_r == (u_fwd.head_r != u_fwd.base_r))),
    (!cur_held || (base_span > held) || (base_span <= PTR_W'(DEPTH - REC_N)))
  };

  assign reader_ok = {
    (!u_fwd.out_valid_r || (u_fwd.out_word_r == head_entry)),
    (!u_fwd.flight_r || (hsr_word_t'(u_fwd.u_ram.o_rdata) == head_entry))
  };

  // the chosen frame in the writer and the reader
  assign chosen_ok = {
    ((phase_r == PH_BEFORE) == (fate_r == F_NONE)),
    ((fate_r != F_NONE) || !chosen_owed_r),
    (!chosen_owed_r || (chosen_ahead_r < owed_r)),
    (!open_r || ((phase_r == PH_IN) && in_frame_r)),
    (!((fate_r == F_STAGED) || (fate_r == F_RELEASED)) || open_r),
    (!((phase_r == PH_IN) && in_frame_r) ||
     (u_fwd.skip_r == (chosen_owed_r ? chosen_ahead_r : 2'd0))),
    (!(open_r && (fate_r == F_STAGED)) || ((u_fwd.wstate_r == W_STAGE) && chosen_owed_r)),
    (!(open_r && (fate_r == F_RELEASED)) || (u_fwd.wstate_r == W_PASS)),
    (!(open_r && (fate_r == F_GONE)) || (u_fwd.wstate_r == W_SKIP)),
    (!(open_r && kept) || ((u_fwd.base_r == chosen_base_r) && (frame_span == PTR_W'(written_r)))),
    (written_r <= IDX_W'(REC_N)),
    (written_r != '0 || (fate_r == F_NONE)),
    (taken_r <= written_r),
    (!done_r || started_r),
    (started_r == (taken_r != '0)),
    (!((kept && !started_r) || (before_left_r != '0)) ||
     ((chosen_base_r - u_fwd.head_r) == before_left_r)),
    (!(kept && started_r) ||
     ((before_left_r == '0) && ((u_fwd.head_r - chosen_base_r) == PTR_W'(taken_r)))),
    (before_left_r <= held),
    ((before_left_r + kept_len) <= held),
    (!(fate_r == F_COMPLETE) || !open_r),
    (!done_r || (taken_r == written_r)),
    (!started_r || (before_left_r == '0)),
    ((fate_r != F_NONE) || (before_left_r == '0)),
    (fate_r <= F_GONE),
    (phase_r <= PH_AFTER),
    (!open_r || ((written_r <= IDX_W'(FRAME_WORDS)) && (fate_r != F_NONE))),
    (!in_chosen || out_open_r),
    ((fate_r != F_NONE) || (!started_r && !open_r && !done_r)),
    ((phase_r != PH_IN) || (in_frame_r && (open_r || (written_r == IDX_W'(REC_N))))),
    (!((phase_r == PH_IN) && ((fate_r == F_COMPLETE) || (fate_r == F_GONE))) ||
       (u_fwd.wstate_r == W_SKIP)),
    (!done_r || (!open_r && ((fate_r == F_COMPLETE) || (fate_r == F_GONE)))),
    (!((fate_r == F_COMPLETE) && !done_r) || (taken_r < written_r)),
    (!live || !chosen_owed_r),
    ((fate_r != F_STAGED) || chosen_owed_r),
    ((before_left_r == '0) || ((base_span >= before_left_r) && (base_span <= held))),
    (&rec_ok)
  };

  // every entry held, from the head on
  logic [DEPTH-1:0] entry_ok;
  logic [PTR_W-1:0] eof_count;

  always_comb begin
    logic      [PTR_W-1:0] off;
    logic      [PTR_W-1:0] pos;
    logic      [PTR_W-1:0] rel;
    hsr_word_t             entry;
    hsr_word_t             prev;
    logic      [      1:0] entry_mark;
    eof_count = '0;
    prev      = '0;
    for (int i = 0; i < DEPTH; i++) begin
      off         = PTR_W'(i);
      pos         = u_fwd.head_r + off;
      entry       = hsr_word_t'(u_fwd.u_ram.g_flop.mem_r[pos[ADDR_W-1:0]]);
      entry_mark  = entry.data[31:30];
      rel         = off - before_left_r;
      entry_ok[i] = 1'b1;
      if (off < held) begin
        if (entry.eof) eof_count = eof_count + 1'b1;
        entry_ok[i] = (entry.sof == ((i == 0) ? !u_fwd.started_r : prev.eof)) &&
            (entry.eof || ((entry.nbytes == 3'd4) && !entry.stomp)) &&
            (entry.nbytes <= 3'd4) && ((entry.nbytes != '0) || entry.stomp) &&
            (!entry.eof || !cur_held || ((u_fwd.base_r - u_fwd.head_r) > off) && !head_is_cur) &&
            ((entry_mark != 2'b00) || (entry == CLOSING_WORD)) &&
            (!(cur_held && (off == base_span)) || entry.sof) &&
            (!((base_span <= held) && (off == (base_span - 1'b1))) || entry.eof);
        if (fate_r == F_NONE) begin
          entry_ok[i] = entry_ok[i] && (entry_mark != MARK_CHOSEN) && (entry_mark != MARK_AFTER);
        end else if (off < before_left_r) begin
          entry_ok[i] = entry_ok[i] && (entry_mark != MARK_CHOSEN) && (entry_mark != MARK_AFTER);
        end else if (rel < kept_len) begin
          entry_ok[i] = entry_ok[i] && (entry == rec_r[IDX_W'(rel)+taken_r]);
        end else begin
          entry_ok[i] = entry_ok[i] && (entry_mark != MARK_CHOSEN) && (entry_mark != MARK_BEFORE);
        end
      end
      prev = entry;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (&inputs_ok);
      assert (&writer_ok);
      assert (&pointers_ok);
      assert (&reader_ok);
      assert (&chosen_ok);
      assert (&entry_ok);
      assert (eof_count == u_fwd.frames_r);
    end
  end

`ifdef CHECK_REACH
  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic wrapped_r = 1'b0;
  logic earlier_whole_r = 1'b0;

  always_ff @(posedge clk) begin
    if (u_fwd.wr_ptr_r[PTR_W-1]) wrapped_r <= 1'b1;
    if (pop && out_word.eof && !out_word.stomp && (out_mark == MARK_BEFORE)) begin
      earlier_whole_r <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // a cut frame leaves with its closing word, after the buffer wrapped
      cover (pop && in_chosen && (out_word == CLOSING_WORD) && wrapped_r);
      // a bad frame that had started leaves stomped
      cover (pop && in_chosen && out_word.eof && out_word.stomp && (out_word.nbytes != '0));
      // a good frame of three words leaves whole behind an earlier frame
      cover (pop && in_chosen && out_word.eof && !out_word.stomp && (taken_r == IDX_W'(2)) &&
             earlier_whole_r);
      // a released frame is dropped at a bad end before it started
      cover ((fate_r == F_RELEASED) && (fate_nxt == F_GONE) && !flush);
      // a later frame leaves after the chosen one
      cover (pop && (out_mark == MARK_AFTER) && out_word.sof && done_r);
      // a flush cuts the chosen frame after its sof word was taken
      cover (in_chosen && flush);
    end
  end
`endif

endmodule
