// =============================================================================
// tb_hsr_fwd_pkg.sv : reference model of the forward buffer
// =============================================================================

package tb_hsr_fwd_pkg;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;

  localparam int FRAME_WORDS = HSR_FRAME_MAX / 4;
  localparam int ENTRY_MAX = FRAME_WORDS + 1;
  localparam int FILL_LIMIT = FWD_WORDS - ENTRY_MAX;

  localparam hsr_word_t CLOSING_WORD = '{
      sof: 1'b0,
      eof: 1'b1,
      nbytes: 3'd0,
      stomp: 1'b1,
      data: '0
  };

  typedef enum int {
    M_IDLE,
    M_STAGE,
    M_PASS,
    M_SKIP
  } mstate_e;

  // ===========================================================================
  // One frame in the buffer
  // ===========================================================================

  class mframe;
    hsr_word_t words         [$];
    int        popped;
    int        id;
    longint    release_cycle;
    bit        whole;

    function new(int id);
      this.id       = id;
      popped        = 0;
      release_cycle = -1;
      whole         = 1'b0;
    endfunction
  endclass

  // ===========================================================================
  // Model
  // ===========================================================================

  // Frames are kept as queues of the words they will be offered with. The
  // model takes one action cycle at a time, in the order of the
  // specification: the transfer, the flush, the sof word or the verdict,
  // then the word.
  class fwd_model;
    mframe   whole_q             [$];
    mframe   cur;
    mstate_e wstate;
    int      owed;
    int      skip;
    bit      admitted;
    int      fill;
    int      pend;
    int      drops_prev;
    bit      started;
    int      next_id;

    // results of the last action cycle
    bit      end_forwarded;
    bit      ev_forwarded;
    bit      ev_not_admitted;
    bit      ev_oversize;
    int      drop_events;
    bit      released_empty;

    // totals
    int      n_sof;
    int      n_admitted;
    int      n_released;
    int      n_discarded;
    int      n_forwarded;
    int      n_stomped;
    int      n_not_admitted;
    int      n_dropped;
    int      n_oversize;
    int      n_cut_started;
    int      n_cut_dropped;
    int      n_bad_stomped;
    int      n_bad_dropped;
    int      n_late_end;
    int      n_flush_frames;
    int      n_flush_started;
    int      n_skipped_verdicts;
    int      max_fill;
    int      n_admit_at_limit;
    int      n_refuse_over_limit;

    function new();
      reset();
      n_sof               = 0;
      n_admitted          = 0;
      n_released          = 0;
      n_discarded         = 0;
      n_forwarded         = 0;
      n_stomped           = 0;
      n_not_admitted      = 0;
      n_dropped           = 0;
      n_oversize          = 0;
      n_cut_started       = 0;
      n_cut_dropped       = 0;
      n_bad_stomped       = 0;
      n_bad_dropped       = 0;
      n_late_end          = 0;
      n_flush_frames      = 0;
      n_flush_started     = 0;
      n_skipped_verdicts  = 0;
      max_fill            = 0;
      n_admit_at_limit    = 0;
      n_refuse_over_limit = 0;
      next_id             = 0;
    endfunction

    function void reset();
      whole_q.delete();
      cur             = null;
      wstate          = M_IDLE;
      owed            = 0;
      skip            = 0;
      admitted        = 1'b0;
      fill            = 0;
      pend            = 0;
      drops_prev      = 0;
      started         = 1'b0;
      end_forwarded   = 1'b0;
      ev_forwarded    = 1'b0;
      ev_not_admitted = 1'b0;
      ev_oversize     = 1'b0;
      drop_events     = 0;
      released_empty  = 1'b0;
    endfunction

    function mframe head();
      if (whole_q.size() != 0) return whole_q[0];
      if (wstate == M_PASS) return cur;
      return null;
    endfunction

    function bit queued();
      return (whole_q.size() != 0) || (wstate == M_PASS);
    endfunction

    function bit word_ready();
      mframe h;
      h = head();
      return (h != null) && (h.popped < h.words.size());
    endfunction

    function hsr_word_t next_word();
      mframe h;
      h = head();
      return h.words[h.popped];
    endfunction

    function void drop_cur();
      fill -= cur.words.size();
      cur = null;
      drop_events++;
    endfunction

    function void finish_cur();
      cur.whole = 1'b1;
      whole_q.push_back(cur);
      cur = null;
    endfunction

    function void action(rx_word_t w, rx_status_t status, hsr_fwd_verdict_t v, bit up, bit enable,
                         bit pop, longint cycle);
      int        fill_start;
      bit        w_sof;
      bit        w_eof;
      bit        bad;
      bit        mine;
      bit        admit;
      bit        cur_started;
      hsr_word_t word;
      mframe     h;

      fill_start      = fill;
      end_forwarded   = 1'b0;
      ev_forwarded    = 1'b0;
      ev_oversize     = 1'b0;
      drop_events     = 0;
      released_empty  = 1'b0;
      ev_not_admitted = v.valid && v.refused;
      if (ev_not_admitted) n_not_admitted++;

      w_sof = w.valid && w.sof;
      w_eof = w.valid && w.eof;
      bad   = status != '0;

      // transfer
      if (pop) begin
        h    = head();
        word = h.words[h.popped];
        h.popped++;
        fill--;
        if (word.eof) begin
          void'(whole_q.pop_front());
          started = 1'b0;
          if (word.stomp) n_stomped++;
          else begin
            ev_forwarded = 1'b1;
            n_forwarded++;
          end
        end else if (word.sof) begin
          started = 1'b1;
        end
      end

      // egress down
      if (!up) begin
        if (started) n_flush_started++;
        drop_events = whole_q.size() + ((cur != null) ? 1 : 0);
        n_flush_frames += drop_events;
        whole_q.delete();
        cur     = null;
        fill    = 0;
        started = 1'b0;
        if ((wstate == M_STAGE) || (wstate == M_PASS)) wstate = M_SKIP;
      end

      // verdicts owed and skipped
      mine = v.valid && (skip == 0) && (wstate == M_STAGE) && !w_sof;
      if (w_sof) skip = owed - int'(v.valid);
      else if (v.valid && (skip != 0)) begin
        skip--;
        n_skipped_verdicts++;
      end
      owed = owed + int'(w_sof) - int'(v.valid);

      if (w_sof) begin
        // admission
        n_sof++;
        admit    = (fill_start <= FILL_LIMIT) && up && enable;
        admitted = admit;
        if (admit) n_admitted++;
        if (admit && fill_start == FILL_LIMIT) n_admit_at_limit++;
        if (up && enable && fill_start == FILL_LIMIT + 1) n_refuse_over_limit++;
        if (admit && w_eof) begin
          n_late_end++;
          drop_events++;
          wstate = M_IDLE;
        end else if (admit) begin
          cur = new(next_id++);
          cur.words.push_back('{sof: 1'b1, eof: 1'b0, nbytes: w.nbytes, stomp: 1'b0,
                              data: w.data});
          fill++;
          wstate = M_STAGE;
        end else begin
          wstate = w_eof ? M_IDLE : M_SKIP;
        end
      end else begin
        // verdict
        if (mine) begin
          if (v.forward) begin
            wstate = M_PASS;
            n_released++;
            cur.release_cycle = cycle;
            released_empty = whole_q.size() == 0;
          end else begin
            wstate = M_SKIP;
            fill -= cur.words.size();
            cur = null;
            n_discarded++;
          end
        end

        // word
        if (w.valid && ((wstate == M_STAGE) || (wstate == M_PASS))) begin
          cur_started = (wstate == M_PASS) && (whole_q.size() == 0) && started;
          if (cur.words.size() == FRAME_WORDS) begin
            ev_oversize = 1'b1;
            n_oversize++;
            if (cur_started) begin
              cur.words.push_back(CLOSING_WORD);
              fill++;
              finish_cur();
              n_cut_started++;
            end else begin
              drop_cur();
              n_cut_dropped++;
            end
            wstate = w_eof ? M_IDLE : M_SKIP;
          end else begin
            word = '{
                sof: 1'b0,
                eof: w.eof,
                nbytes: w.nbytes,
                stomp: w.eof && bad,
                data: w.data
            };
            if (!w_eof) begin
              cur.words.push_back(word);
              fill++;
            end else begin
              if (status.oversize) begin
                ev_oversize = 1'b1;
                n_oversize++;
              end
              if ((wstate == M_PASS) && (!bad || cur_started)) begin
                cur.words.push_back(word);
                fill++;
                end_forwarded = !bad;
                if (bad) n_bad_stomped++;
                finish_cur();
              end else begin
                if (wstate == M_STAGE) n_late_end++;
                else n_bad_dropped++;
                drop_cur();
              end
              wstate = M_IDLE;
            end
          end
        end else if (w_eof) begin
          wstate = M_IDLE;
        end
      end

      n_dropped += drop_events;
      pend = pend - ((pend != 0) ? 1 : 0) + drops_prev;
      drops_prev = drop_events;
      if (fill > max_fill) max_fill = fill;
    endfunction
  endclass

endpackage
