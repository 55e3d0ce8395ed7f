// =============================================================================
// tb_hsr_fwd.sv : unit testbench of tbr_hsr_fwd
// =============================================================================

module tb_hsr_fwd;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tb_hsr_fwd_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int VERDICT_LAT = HSR_PARSE_LAT + HSR_HDR_LAT;
  localparam int END_SPACING = DD_LAT_MAX + 8;
  localparam int READ_STALL_MAX = 2;
  localparam int HDR_SPACING = CLS_LAT_MAX;
  localparam int PARSE_LAT = HSR_PARSE_LAT;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            enable;
  logic                            egress_up;
  rx_word_t                        word;
  rx_end_t                         frame_end;
  logic                            admitted;
  hsr_fwd_verdict_t                verdict;
  logic                            end_valid;
  logic                            end_forwarded;
  logic                            queued;
  logic                            valid;
  hsr_word_t                       out_word;
  logic                            ready;
  logic             [FWD_ADDR_W:0] fill;
  hsr_fwd_count_t                  count;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tbr_hsr_fwd u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_enable       (enable),
      .i_egress_up    (egress_up),
      .i_word         (word),
      .i_end          (frame_end),
      .o_admitted     (admitted),
      .i_verdict      (verdict),
      .o_end_valid    (end_valid),
      .o_end_forwarded(end_forwarded),
      .o_queued       (queued),
      .o_valid        (valid),
      .o_word         (out_word),
      .i_ready        (ready),
      .o_fill         (fill),
      .o_count        (count)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  fwd_model model;
  longint   cycle;
  int       checks;
  int       errors;
  string    test_name;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("%s @%0d: %s", test_name, cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  initial begin
    #1;
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Test settings
  // ===========================================================================

  int frames_total;
  int len_short_pct;  // 1 to 63 bytes
  int len_long_pct;  // 1,537 to 2,000 bytes
  int len_edge_pct;  // 1,532 to 1,541 bytes
  int len_min_mid;
  int len_max_mid;
  int bad_pct;
  int abort_pct;
  int gap_min;
  int gap_max;
  int ifg_min;
  int ifg_max;
  int candidate_pct;
  int marked_pct;
  int ready_mode;  // 0 always, 1 random, 2 long stalls, 3 buffer filling rounds, 4 eof at flush
  int ready_pct;
  int down_per_mille;  // chance per frame of an egress-down spell
  int down_max;
  int disable_pct;
  int reset_every;
  bit idle_junk;  // words with valid low carry random fields

  // ===========================================================================
  // Frame driver
  // ===========================================================================

  typedef struct {
    longint           cycle;
    hsr_fwd_verdict_t v;
  } verdict_sched_t;

  rx_word_t       fr_words            [$];
  rx_status_t     fr_status;
  int             fr_idx;
  int             fr_hidx;
  bit             fr_active;
  longint         next_word_cycle;
  longint         next_frame_cycle;
  longint         last_end_cycle;
  longint         last_hdr_cycle;
  int             frames_sent;
  bit             start_after_reset;
  int             reset_left;
  longint         next_reset_cycle;
  int             resets_done;
  int             down_left;
  int             stall_left;
  int             eof_step;
  bit             fill_round_oversize;
  int             fill_rounds;
  bit             run;
  bit             draining;
  bit             exact_fill;
  int             round_target;
  int             oversize_fill_min;
  int             oversize_fill_max;

  verdict_sched_t verdict_q           [$];
  longint         hdr_q               [$];

  function automatic int pick_length();
    int r;
    r = $urandom_range(99);
    // buffer filling rounds: medium frames, then frames that bring the fill
    // close to the round's target, then one oversize frame
    if (ready_mode == 3) begin
      if (fill_round_oversize || draining) return $urandom_range(600, 120);
      if (model.fill >= round_target - 8) return $urandom_range(2000, 1537);
      if (model.fill < round_target - 150) return $urandom_range(600, 120);
      exact_fill = 1'b1;
      return (round_target - model.fill) * 4;
    end
    if (r < len_short_pct) return $urandom_range(63, 1);
    r -= len_short_pct;
    if (r < len_long_pct) return $urandom_range(2000, 1537);
    r -= len_long_pct;
    if (r < len_edge_pct) return $urandom_range(1541, 1532);
    return $urandom_range(len_max_mid, len_min_mid);
  endfunction

  // builds the receive words of one frame and its status
  task automatic build_frame();
    int         len;
    int         nwords;
    bit         abort;
    rx_word_t   w;
    rx_status_t st;

    exact_fill = 1'b0;
    len = pick_length();
    if (ready_mode == 3 && len > HSR_FRAME_MAX) begin
      fill_round_oversize = 1'b1;
      if (model.fill < oversize_fill_min) oversize_fill_min = model.fill;
      if (model.fill > oversize_fill_max) oversize_fill_max = model.fill;
    end
    st = '0;
    if ($urandom_range(99) < bad_pct) begin
      st = rx_status_t'($urandom_range(63, 1));
      st.abort = 1'b0;
    end
    if (len < FRAME_MIN && $urandom_range(3) != 0) st.runt = 1'b1;
    if (len > HSR_FRAME_MAX && $urandom_range(1) != 0) st.oversize = 1'b1;
    abort = $urandom_range(99) < abort_pct;
    if (exact_fill) begin
      st    = '0;
      abort = 1'b0;
    end

    fr_words.delete();
    nwords = (len + 3) / 4;
    if (abort) nwords = $urandom_range(nwords, 1);
    for (int i = 0; i < nwords; i++) begin
      w.valid  = 1'b1;
      w.sof    = i == 0;
      w.eof    = !abort && (i == nwords - 1);
      w.nbytes = 3'd4;
      if (w.eof && (len % 4 != 0)) w.nbytes = 3'(len % 4);
      w.data = $urandom();
      for (int b = 0; b < 4; b++) if (b >= w.nbytes) w.data[8*b+:8] = 8'h00;
      fr_words.push_back(w);
    end
    if (abort) begin
      w = '{valid: 1'b1, sof: 1'b0, eof: 1'b1, nbytes: 3'd0, data: 32'h0};
      fr_words.push_back(w);
      st.abort = 1'b1;
    end

    fr_status = st;
    fr_hidx   = ($urandom_range(1) != 0) ? 4 : 5;
    if (fr_hidx > fr_words.size() - 1) fr_hidx = fr_words.size() - 1;
    fr_idx    = 0;
    fr_active = 1'b1;
  endtask

  function automatic int gap();
    return $urandom_range(gap_max, gap_min);
  endfunction

  // a word with valid low, all zero unless the test asks for random fields
  function automatic rx_word_t idle_word();
    rx_word_t w;
    w = '0;
    if (idle_junk) begin
      w.sof    = 1'($urandom);
      w.eof    = 1'($urandom);
      w.nbytes = 3'($urandom);
      w.data   = $urandom();
    end
    return w;
  endfunction

  // ===========================================================================
  // Stimulus, on the falling edge
  // ===========================================================================

  always @(negedge clk) begin
    if (!run) begin
      word      <= '0;
      frame_end <= '0;
      verdict   <= '0;
    end else begin
      drive_cycle();
    end
  end

  task automatic drive_cycle();
    word      <= idle_word();
    frame_end <= '0;
    verdict   <= '0;

    // core reset in mid-traffic
    if (reset_left > 0) begin
      rst_n <= 1'b0;
      reset_left--;
      if (reset_left == 0) start_after_reset = 1'b1;
    end else if (reset_every > 0 && cycle >= next_reset_cycle && frames_sent < frames_total) begin
      rst_n <= 1'b0;
      reset_left = $urandom_range(4, 0);
      if (reset_left == 0) start_after_reset = 1'b1;
      next_reset_cycle = cycle + $urandom_range(2 * reset_every, reset_every / 2);
      resets_done++;
      fr_active = 1'b0;
      verdict_q.delete();
      hdr_q.delete();
    end else begin
      rst_n <= 1'b1;

      // a frame starts in the first cycle after a reset
      if (start_after_reset) begin
        start_after_reset = 1'b0;
        if (frames_sent < frames_total) begin
          build_frame();
          next_word_cycle = cycle;
        end
      end else if (!fr_active && frames_sent < frames_total && cycle >= next_frame_cycle) begin
        build_frame();
        next_word_cycle = cycle;
      end

      if (fr_active && cycle >= next_word_cycle &&
          !(fr_words[fr_idx].eof && cycle < last_end_cycle + END_SPACING) &&
          !(fr_words[fr_idx].sof && cycle <= last_hdr_cycle + HDR_SPACING)) begin
        word <= fr_words[fr_idx];
        if (fr_idx == fr_hidx) begin
          hdr_q.push_back(cycle);
          last_hdr_cycle = cycle;
        end
        if (fr_words[fr_idx].eof) begin
          frame_end.valid  <= 1'b1;
          frame_end.status <= fr_status;
          frame_end.length <= LEN_W'(fr_words.size() * 4);
          last_end_cycle = cycle;
          fr_active      = 1'b0;
          frames_sent++;
          next_frame_cycle = cycle + $urandom_range(ifg_max, ifg_min);
        end
        fr_idx++;
        next_word_cycle = cycle + gap();
      end

      if (verdict_q.size() != 0 && verdict_q[0].cycle == cycle) begin
        verdict <= verdict_q[0].v;
        void'(verdict_q.pop_front());
      end
    end

    // egress up and down; in reader mode 4 the egress goes down while an eof
    // word waits on the output, which the reader takes one cycle later
    if (ready_mode == 4 && eof_step == 0 && down_left == 0 && valid && out_word.eof) begin
      if ($urandom_range(3) == 0) begin
        eof_step  = 2;
        down_left = $urandom_range(down_max, 1);
      end
    end
    if (down_left > 0) begin
      down_left--;
      egress_up <= 1'b0;
    end else begin
      egress_up <= 1'b1;
      if (down_per_mille > 0 && $urandom_range(999_999) < down_per_mille * 20) begin
        down_left = $urandom_range(down_max, 1);
      end
    end

    // port and forwarding enable
    if (disable_pct > 0 && $urandom_range(9_999) == 0) enable <= 1'b0;
    else if ($urandom_range(299) == 0) enable <= 1'b1;

    // reader
    case (ready_mode)
      0: ready <= 1'b1;
      1: ready <= $urandom_range(99) < ready_pct;
      2: begin
        if (stall_left > 0) begin
          stall_left--;
          ready <= 1'b0;
        end else begin
          ready <= $urandom_range(99) < ready_pct;
          if ($urandom_range(999) == 0) stall_left = $urandom_range(6000, 500);
        end
      end
      4: begin
        if (eof_step == 2) begin
          ready <= 1'b0;
          eof_step = 1;
        end else if (eof_step == 1) begin
          ready <= 1'b1;
          eof_step = 0;
        end else begin
          ready <= $urandom_range(99) < ready_pct;
        end
      end
      default: begin
        // stalled while the buffer fills up to an oversize frame, then drained;
        // in every second round reading starts with the oversize frame, so the
        // reader catches up with it before its cut
        if (fill_round_oversize && !fr_active) draining = 1'b1;
        if (draining || (fill_round_oversize && fill_rounds[0])) begin
          ready <= 1'b1;
          if (draining && model.fill < 100) begin
            fill_round_oversize = 1'b0;
            draining = 1'b0;
            fill_rounds++;
            if ($urandom_range(1) != 0)
              round_target = $urandom_range(FILL_LIMIT + 1, FILL_LIMIT - 1);
            else round_target = $urandom_range(FILL_LIMIT, 1500);
          end
        end else begin
          ready <= 1'b0;
        end
      end
    endcase
  endtask

  // ===========================================================================
  // Model and checks, on the rising edge
  // ===========================================================================

  rx_word_t         prev_word;
  rx_status_t       prev_status;
  logic             prev_end_valid;
  hsr_fwd_verdict_t prev_verdict;
  logic             prev_up;
  logic             prev_enable;
  int               read_stall;
  longint           catch_ups;
  longint           lat_min;
  longint           lat_max;
  longint           lat_count;
  longint           release_cycle_q     [$];
  int               forwarded_pulses;
  int               dropped_pulses;
  int               oversize_pulses;
  int               not_admitted_pulses;
  int               flush_eof_pops;
  int               drop_pops;
  int               junk_sof_resets;

  task automatic sample_cycle();
    bit               pop;
    int               dropped_before;
    hsr_fwd_verdict_t v;
    mframe            h;

    if (!rst_n) begin
      if (reset_left == 0 && !word.valid && word.sof) junk_sof_resets++;
      model.reset();
      prev_word      = '0;
      prev_end_valid = 1'b0;
      prev_verdict   = '0;
      prev_up        = 1'b0;
      prev_enable    = 1'b0;
      read_stall     = 0;
      return;
    end

    // registered outputs: the state after the previous action cycle
    check(int'(fill) == model.fill, $sformatf("o_fill %0d, model %0d", fill, model.fill));
    check(queued == model.queued(), $sformatf("o_queued %0b, model %0b", queued, model.queued()));
    check(count.forwarded == model.ev_forwarded, "count forwarded");
    check(count.not_admitted == model.ev_not_admitted, "count not_admitted");
    check(count.oversize_cut == model.ev_oversize, "count oversize_cut");
    check(count.dropped == (model.pend != 0), $sformatf("count dropped, pending %0d", model.pend));
    forwarded_pulses += int'(count.forwarded);
    dropped_pulses += int'(count.dropped);
    oversize_pulses += int'(count.oversize_cut);
    not_admitted_pulses += int'(count.not_admitted);

    // offered word
    if (valid) begin
      check(model.word_ready(), "word offered with none ready");
      if (model.word_ready()) begin
        check(out_word == model.next_word(), $sformatf(
              "word %p, expected %p", out_word, model.next_word()));
        h = model.head();
        if (h.popped == 0 && h.release_cycle >= 0 && release_cycle_q.size() != 0 &&
            release_cycle_q[0] == h.release_cycle) begin
          lat_count++;
          if (cycle - h.release_cycle < lat_min) lat_min = cycle - h.release_cycle;
          if (cycle - h.release_cycle > lat_max) lat_max = cycle - h.release_cycle;
          void'(release_cycle_q.pop_front());
        end
      end
    end
    if (valid || !model.word_ready()) begin
      read_stall = 0;
    end else if (!prev_word.valid) begin
      read_stall++;
      check(read_stall <= READ_STALL_MAX, $sformatf(
            "word ready but not offered for %0d cycles", read_stall));
    end
    if (!valid && model.wstate == M_PASS && model.whole_q.size() == 0 && model.cur.popped != 0 &&
        !model.word_ready())
      catch_ups++;

    // action cycle
    pop = valid && ready;
    if (pop && !prev_up && out_word.eof) flush_eof_pops++;
    dropped_before = model.n_discarded + model.n_bad_dropped + model.n_late_end +
        model.n_cut_dropped;
    model.action(prev_word, prev_status, prev_verdict, prev_up, prev_enable, pop, cycle - 1);
    if (pop && prev_up && (model.n_discarded + model.n_bad_dropped + model.n_late_end +
                           model.n_cut_dropped) > dropped_before)
      drop_pops++;
    if (model.released_empty) begin
      release_cycle_q.delete();
      release_cycle_q.push_back(cycle - 1);
    end

    check(admitted == model.admitted, $sformatf(
          "o_admitted %0b, model %0b", admitted, model.admitted));
    check(end_valid == prev_end_valid, "o_end_valid");
    check(end_forwarded == model.end_forwarded, $sformatf(
          "o_end_forwarded %0b, model %0b", end_forwarded, model.end_forwarded));

    // duplicate discard stand-in: admission sampled with the header record
    if (hdr_q.size() != 0 && hdr_q[0] + PARSE_LAT == cycle) begin
      bit candidate;
      bit marked;
      candidate = $urandom_range(99) < candidate_pct;
      marked    = $urandom_range(99) < marked_pct;
      v.valid   = 1'b1;
      v.forward = admitted && candidate && !marked;
      v.refused = !admitted && candidate && !marked;
      v.dup     = candidate && marked;
      verdict_q.push_back('{cycle: hdr_q[0] + VERDICT_LAT, v: v});
      void'(hdr_q.pop_front());
    end

    prev_word      = word;
    prev_status    = frame_end.status;
    prev_end_valid = frame_end.valid;
    prev_verdict   = verdict;
    prev_up        = egress_up;
    prev_enable    = enable;
  endtask

  always @(posedge clk) begin
    sample_cycle();
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic set_defaults();
    frames_total   = 2000;
    len_short_pct  = 25;
    len_long_pct   = 10;
    len_edge_pct   = 10;
    len_min_mid    = 64;
    len_max_mid    = 1536;
    bad_pct        = 30;
    abort_pct      = 5;
    gap_min        = 1;
    gap_max        = 24;
    ifg_min        = 9;
    ifg_max        = 120;
    candidate_pct  = 85;
    marked_pct     = 20;
    ready_mode     = 1;
    ready_pct      = 60;
    down_per_mille = 0;
    down_max       = 300;
    disable_pct    = 0;
    reset_every    = 0;
    idle_junk      = 1'b0;
  endtask

  task automatic configure(string name);
    set_defaults();
    case (name)
      "random": begin
        down_per_mille = 1;
        disable_pct    = 1;
      end
      "linerate": begin
        frames_total  = 300;
        len_short_pct = 0;
        len_long_pct  = 0;
        len_edge_pct  = 5;
        bad_pct       = 10;
        abort_pct     = 2;
        gap_min       = 18;
        gap_max       = 19;
        ifg_min       = 92;
        ifg_max       = 100;
        ready_mode    = 0;
      end
      "backpressure": begin
        frames_total = 2000;
        len_max_mid  = 600;
        gap_min      = 2;
        gap_max      = 8;
        ifg_min      = 20;
        ifg_max      = 60;
        ready_mode   = 2;
        ready_pct    = 40;
      end
      "oversize": begin
        frames_total  = 600;
        bad_pct       = 10;
        abort_pct     = 0;
        gap_min       = 17;
        gap_max       = 19;
        ifg_min       = 92;
        ifg_max       = 120;
        candidate_pct = 100;
        marked_pct    = 0;
        ready_mode    = 3;
      end
      "flush": begin
        frames_total   = 1500;
        down_per_mille = 40;
        down_max       = 400;
        ready_pct      = 50;
      end
      "reset": begin
        frames_total = 1500;
        reset_every  = 6000;
        ready_pct    = 70;
      end
      "flush_eof": begin
        frames_total  = 600;
        len_short_pct = 40;
        len_long_pct  = 0;
        len_max_mid   = 400;
        ifg_max       = 40;
        ready_mode    = 4;
        ready_pct     = 70;
        down_max      = 20;
      end
      "drop_pop": begin
        frames_total  = 800;
        len_long_pct  = 0;
        len_max_mid   = 600;
        bad_pct       = 40;
        gap_max       = 4;
        ifg_max       = 40;
        candidate_pct = 100;
        marked_pct    = 40;
        ready_pct     = 20;
      end
      "reset_junk": begin
        frames_total = 800;
        len_max_mid  = 600;
        reset_every  = 3000;
        ready_pct    = 70;
        idle_junk    = 1'b1;
      end
      "owed": begin
        frames_total  = 3000;
        len_short_pct = 60;
        len_long_pct  = 0;
        len_edge_pct  = 0;
        len_max_mid   = 200;
        gap_min       = 1;
        gap_max       = 3;
        ifg_min       = 9;
        ifg_max       = 30;
        ready_pct     = 80;
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // requirements that show the test reached the cases it is there for
  task automatic check_reached(string name);
    check(model.n_forwarded > 0, "no frame forwarded");
    case (name)
      "random": begin
        check(model.n_bad_stomped > 0 && model.n_bad_dropped > 0, "bad ends not both seen");
        check(model.n_discarded > 0 && model.n_oversize > 0, "discard or oversize not seen");
      end
      "linerate": check(catch_ups > 0 && model.n_bad_stomped > 0, "no catch-up or stomp");
      "backpressure":
      check(model.n_sof > model.n_admitted && model.max_fill > FILL_LIMIT, "buffer never full");
      "oversize": begin
        check(model.n_cut_started > 0, "no oversize frame cut after it started");
        check(model.n_cut_dropped > 0, "no oversize frame dropped at the cut");
        check(model.n_admit_at_limit > 0 && model.n_refuse_over_limit > 0,
              "admission limit not met from both sides");
      end
      "flush":
      check(model.n_flush_started > 0 && model.n_flush_frames > 10, "flush cases not seen");
      "reset": check(resets_done > 2, "too few resets");
      "owed": check(model.n_skipped_verdicts > 0 && model.n_late_end > 0, "no late verdict");
      "flush_eof":
      check(flush_eof_pops > 20, $sformatf("%0d eof words taken in a flush", flush_eof_pops));
      "drop_pop":
      check(drop_pops > 20, $sformatf(
            "%0d frames dropped or discarded while a word was taken", drop_pops));
      "reset_junk":
      check(resets_done > 5 && junk_sof_resets > 2, $sformatf(
            "%0d resets, %0d with a sof-marked idle word last", resets_done, junk_sof_resets));
      default: ;
    endcase
  endtask

  initial begin
    model               = new();
    cycle               = 0;
    checks              = 0;
    errors              = 0;
    rst_n               = 1'b0;
    enable              = 1'b1;
    egress_up           = 1'b1;
    ready               = 1'b0;
    word                = '0;
    frame_end           = '0;
    verdict             = '0;
    fr_active           = 1'b0;
    run                 = 1'b0;
    frames_sent         = 0;
    start_after_reset   = 1'b0;
    reset_left          = 0;
    resets_done         = 0;
    down_left           = 0;
    stall_left          = 0;
    eof_step            = 0;
    last_end_cycle      = -100;
    last_hdr_cycle      = -100;
    next_frame_cycle    = 20;
    fill_round_oversize = 1'b0;
    fill_rounds         = 0;
    draining            = 1'b0;
    round_target        = FILL_LIMIT;
    oversize_fill_min   = FWD_WORDS;
    oversize_fill_max   = 0;
    read_stall          = 0;
    catch_ups           = 0;
    lat_min             = 1_000_000;
    lat_max             = 0;
    lat_count           = 0;
    forwarded_pulses    = 0;
    dropped_pulses      = 0;
    oversize_pulses     = 0;
    not_admitted_pulses = 0;
    flush_eof_pops      = 0;
    drop_pops           = 0;
    junk_sof_resets     = 0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    configure(test_name);
    next_reset_cycle = reset_every;

    repeat (8) @(posedge clk);
    run = 1'b1;

    wait (frames_sent >= frames_total);

    // drain with the port up and the reader always ready
    ready_mode     = 0;
    down_per_mille = 0;
    reset_every    = 0;
    repeat (400) @(posedge clk);
    for (
        int i = 0;
        i < 100_000 && (model.queued() || model.pend != 0 || model.drops_prev != 0 || down_left != 0);
        i++
    )
    @(posedge clk);
    repeat (20) @(posedge clk);
    check(!model.queued() && model.fill == 0 && fill == 0, "buffer not empty after the drain");
    check(!valid, "word offered after the drain");

    check_reached(test_name);

    $display("MEASURE hsr_fwd_frames_sent %0d", frames_sent);
    $display("MEASURE hsr_fwd_frames_admitted %0d", model.n_admitted);
    $display("MEASURE hsr_fwd_frames_forwarded %0d", model.n_forwarded);
    $display("MEASURE hsr_fwd_frames_stomped %0d", model.n_stomped);
    $display("MEASURE hsr_fwd_frames_dropped %0d", model.n_dropped);
    $display("MEASURE hsr_fwd_frames_discarded %0d", model.n_discarded);
    $display("MEASURE hsr_fwd_oversize_cut %0d", model.n_oversize);
    $display("MEASURE hsr_fwd_count_pulses %0d/%0d/%0d/%0d", forwarded_pulses, not_admitted_pulses,
             dropped_pulses, oversize_pulses);
    $display("MEASURE hsr_fwd_max_fill %0d", model.max_fill);
    $display("MEASURE hsr_fwd_catch_up_cycles %0d", catch_ups);
    if (lat_count > 0)
      $display(
          "MEASURE hsr_fwd_verdict_to_first_word %0d..%0d cycles over %0d frames",
          lat_min,
          lat_max,
          lat_count
      );
    $display("MEASURE hsr_fwd_resets %0d", resets_done);
    if (test_name inside {"flush_eof", "drop_pop", "reset_junk"})
      $display(
          "MEASURE hsr_fwd_edge_cases %0d/%0d/%0d", flush_eof_pops, drop_pops, junk_sof_resets
      );
    if (ready_mode == 3 || test_name == "oversize")
      $display("MEASURE hsr_fwd_oversize_sof_fill %0d..%0d", oversize_fill_min, oversize_fill_max);

    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
