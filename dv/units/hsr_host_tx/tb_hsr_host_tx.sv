// =============================================================================
// tb_hsr_host_tx.sv : smoke testbench of the HSR host transmit buffers
// =============================================================================

`timescale 1ns / 1ps

module tb_hsr_host_tx;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;

  // ===========================================================================
  // Constants of the specification
  // ===========================================================================

  localparam real CORE_HALF_NS = 0.869565;

  localparam int CLASS_NRM = 0;
  localparam int CLASS_EXP = 1;
  localparam int CLASS_COUNT = 2;
  localparam int PORT_COUNT = 2;

  localparam int BUFFER_WORDS[CLASS_COUNT] = '{3072, 1024};
  localparam int ROOM_WORDS = 380;
  localparam int UNSENT_LIMIT = 32;
  localparam int FRAME_MIN = 14;
  localparam int FRAME_MAX = 1518;
  localparam int STORE_TO_SOF_MAX = 7;
  localparam int WORD_GAP_MAX = 5;
  localparam int WORD_GAP_STEADY = 4;
  localparam int BEAT_GAP = 2;
  localparam int ADMIT_TO_BEAT_MAX = 2;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  localparam string CLASS_NAME[CLASS_COUNT] = '{"normal", "express"};
  localparam string PORT_NAME[PORT_COUNT] = '{"A", "B"};

  // ===========================================================================
  // Expected frames
  // ===========================================================================

  class frame_t;
    byte unsigned       data          [         $];
    int                 length;
    bit                 express;
    bit                 ts_req;
    bit           [7:0] ts_tag;
    int                 seq;
    int                 refs;
    longint             store_cycle;
    longint             release_cycle;
    longint             gone_cycle;
    bit                 idle_store    [PORT_COUNT];
  endclass

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                  clk;
  logic                                  rst_n;
  logic                                  tvalid;
  logic                                  tready;
  logic            [    AXIS_DATA_W-1:0] tdata;
  logic            [    AXIS_KEEP_W-1:0] tkeep;
  logic                                  tlast;
  logic            [    AXIS_USER_W-1:0] tuser;
  logic            [         PORT_N-1:0] up;
  logic            [         PORT_N-1:0] exp_queued;
  logic            [         PORT_N-1:0] exp_valid;
  hsr_word_t       [         PORT_N-1:0] exp_word;
  hsr_local_desc_t [         PORT_N-1:0] exp_desc;
  logic            [         PORT_N-1:0] exp_ready;
  logic            [         PORT_N-1:0] nrm_queued;
  logic            [         PORT_N-1:0] nrm_valid;
  hsr_word_t       [         PORT_N-1:0] nrm_word;
  hsr_local_desc_t [         PORT_N-1:0] nrm_desc;
  logic            [         PORT_N-1:0] nrm_ready;
  logic            [HOST_EXP_FILL_W-1:0] exp_fill;
  logic            [HOST_NRM_FILL_W-1:0] nrm_fill;
  logic            [  HOST_UNSENT_W-1:0] unsent;
  hsr_htx_count_t                        count;

  tbr_hsr_host_tx u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_axis_tvalid(tvalid),
      .o_axis_tready(tready),
      .i_axis_tdata (tdata),
      .i_axis_tkeep (tkeep),
      .i_axis_tlast (tlast),
      .i_axis_tuser (tuser),
      .i_up         (up),
      .o_exp_queued (exp_queued),
      .o_exp_valid  (exp_valid),
      .o_exp_word   (exp_word),
      .o_exp_desc   (exp_desc),
      .i_exp_ready  (exp_ready),
      .o_nrm_queued (nrm_queued),
      .o_nrm_valid  (nrm_valid),
      .o_nrm_word   (nrm_word),
      .o_nrm_desc   (nrm_desc),
      .i_nrm_ready  (nrm_ready),
      .o_exp_fill   (exp_fill),
      .o_nrm_fill   (nrm_fill),
      .o_unsent     (unsent),
      .o_count      (count)
  );

  initial clk = 1'b0;
  always #(CORE_HALF_NS) clk = ~clk;

  // ===========================================================================
  // Streams by class
  // ===========================================================================

  logic            [PORT_N-1:0] queued_of[CLASS_COUNT];
  logic            [PORT_N-1:0] valid_of [CLASS_COUNT];
  hsr_word_t       [PORT_N-1:0] word_of  [CLASS_COUNT];
  hsr_local_desc_t [PORT_N-1:0] desc_of  [CLASS_COUNT];
  logic            [PORT_N-1:0] ready_of [CLASS_COUNT];
  int                           fill_of  [CLASS_COUNT];

  assign queued_of[CLASS_EXP] = exp_queued;
  assign queued_of[CLASS_NRM] = nrm_queued;
  assign valid_of[CLASS_EXP]  = exp_valid;
  assign valid_of[CLASS_NRM]  = nrm_valid;
  assign word_of[CLASS_EXP]   = exp_word;
  assign word_of[CLASS_NRM]   = nrm_word;
  assign desc_of[CLASS_EXP]   = exp_desc;
  assign desc_of[CLASS_NRM]   = nrm_desc;
  assign exp_ready            = ready_of[CLASS_EXP];
  assign nrm_ready            = ready_of[CLASS_NRM];
  assign fill_of[CLASS_EXP]   = int'(exp_fill);
  assign fill_of[CLASS_NRM]   = int'(nrm_fill);

  // ===========================================================================
  // Test state
  // ===========================================================================

  int                 errors;
  int                 checks;
  longint             cycle;
  int                 ready_pct         [ PORT_COUNT];
  int                 nrm_ready_pct     [ PORT_COUNT];
  bit                 express_first     [ PORT_COUNT];
  bit                 offer_first;

  // model
  frame_t             expected          [CLASS_COUNT] [PORT_COUNT] [$];
  int                 received          [CLASS_COUNT] [PORT_COUNT];
  longint             last_word_cycle   [CLASS_COUNT] [PORT_COUNT];
  longint             last_ready_low    [CLASS_COUNT] [PORT_COUNT];
  int                 seq_model;
  int                 held_frames;
  int                 held_words        [CLASS_COUNT];
  frame_t             buffer_order      [CLASS_COUNT] [         $];
  frame_t             distance_order    [CLASS_COUNT] [         $];
  int                 distance_model;
  int                 newest_sent       [ PORT_COUNT];
  bit                 sent_any          [ PORT_COUNT];
  int                 unsent_delta      [longint];
  int                 fill_delta        [CLASS_COUNT] [longint];
  int                 unsent_model;
  int                 fill_model        [CLASS_COUNT];
  byte unsigned       beat_bytes        [          $];
  int                 beat_count;
  bit                 beat_keep_bad;
  bit                 first_express;
  bit                 first_ts_req;
  bit           [7:0] first_ts_tag;
  bit                 end_pending;
  frame_t             end_frame;
  bit                 end_good;
  longint             idle_from;
  longint             admit_cycle;
  longint             last_beat_cycle;
  longint             reset_release;

  // totals and figures
  int                 stored_total;
  int                 dropped_total;
  int                 delivered_total;
  int                 held_seq_cycles;
  int                 held_few_unsent;
  int                 held_room_cycles;
  int                 unsent_peak;
  int                 distance_peak;
  int                 copy_skew_peak;
  int                 store_to_sof_peak;
  int                 word_gap_peak;
  int                 beat_gap_peak;
  int                 first_after_reset;

  // The stimulus waits for tready without a bound, so a stream that never
  // resumes ends here. A test can set a tighter bound with +watchdog=N.
  longint             watchdog_cycles;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WATCHDOG_CYCLES;
    #1;
    forever begin
      @(posedge clk);
      if (cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic int words_of(int length);
    return (length + 3) / 4;
  endfunction

  // sequence numbers from a to b, across the 16-bit wrap, in -32768..32767
  function automatic int seq_diff(int a, int b);
    int diff;
    diff = (b - a) & 16'hFFFF;
    return (diff >= 32768) ? diff - 65536 : diff;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  function automatic void model_reset();
    for (int c = 0; c < CLASS_COUNT; c++) begin
      for (int q = 0; q < PORT_COUNT; q++) begin
        expected[c][q].delete();
        received[c][q] = 0;
      end
      held_words[c] = 0;
      buffer_order[c].delete();
      distance_order[c].delete();
      fill_delta[c].delete();
      fill_model[c] = 0;
    end
    unsent_delta.delete();
    unsent_model = 0;
    seq_model    = 0;
    distance_model = 0;
    sent_any = '{0, 0};
    held_frames = 0;
    beat_bytes.delete();
    beat_count    = 0;
    end_pending   = 1'b0;
    idle_from     = cycle + 1;
    reset_release = cycle + 1;
    admit_cycle   = -1;
  endfunction

  function automatic void release_frame(frame_t frame);
    frame.refs--;
    if (frame.refs == 0) begin
      frame.release_cycle = cycle;
      held_frames--;
      held_words[frame.express?CLASS_EXP : CLASS_NRM] -= words_of(frame.length);
    end
  endfunction

  // the buffers hold at least what some port still needs
  function automatic void check_status();
    check(int'(unsent) <= UNSENT_LIMIT, $sformatf("o_unsent %0d above %0d", unsent, UNSENT_LIMIT));
    check(int'(unsent) >= held_frames, $sformatf(
          "o_unsent %0d below %0d frames still needed", unsent, held_frames));
    for (int c = 0; c < CLASS_COUNT; c++) begin
      check(fill_of[c] <= BUFFER_WORDS[c], $sformatf(
            "%s fill %0d above the buffer size", CLASS_NAME[c], fill_of[c]));
      check(fill_of[c] >= held_words[c], $sformatf(
            "%s fill %0d below %0d words still needed", CLASS_NAME[c], fill_of[c], held_words[c]));
      for (int q = 0; q < PORT_COUNT; q++) begin
        check(queued_of[c][q] == (up[q] && expected[c][q].size() > 0), $sformatf(
              "%s queued of port %s is %0b with %0d frames expected, up %0b",
              CLASS_NAME[c],
              PORT_NAME[q],
              queued_of[c][q],
              expected[c][q].size(),
              up[q]
              ));
        if (!up[q]) check(!valid_of[c][q], "valid on a port that is down");
      end
    end
    if (int'(unsent) > unsent_peak) unsent_peak = int'(unsent);
  endfunction

  // one word handshake on one stream
  function automatic void port_word(int c, int q);
    hsr_word_t       word;
    hsr_local_desc_t desc;
    frame_t          frame;
    int              base;
    int              nbytes;
    bit              last;

    word = word_of[c][q];
    desc = desc_of[c][q];
    if (expected[c][q].size() == 0) begin
      fail($sformatf("%s word on port %s with no frame expected", CLASS_NAME[c], PORT_NAME[q]));
      return;
    end
    frame  = expected[c][q][0];
    base   = 4 * received[c][q];
    last   = (base + 4 >= frame.length);
    nbytes = last ? frame.length - base : 4;

    if (received[c][q] > 0 && last_ready_low[c][q] < last_word_cycle[c][q]) begin
      if (int'(cycle - last_word_cycle[c][q]) > word_gap_peak)
        word_gap_peak = int'(cycle - last_word_cycle[c][q]);
      check(cycle - last_word_cycle[c][q] <= WORD_GAP_MAX, $sformatf(
            "%s words of port %s %0d cycles apart",
            CLASS_NAME[c],
            PORT_NAME[q],
            cycle - last_word_cycle[c][q]
            ));
    end
    last_word_cycle[c][q] = cycle;

    if (received[c][q] == 0 && frame.idle_store[q] && last_ready_low[c][q] < frame.store_cycle) begin
      if (int'(cycle - frame.store_cycle) > store_to_sof_peak)
        store_to_sof_peak = int'(cycle - frame.store_cycle);
      check(cycle - frame.store_cycle <= STORE_TO_SOF_MAX, $sformatf(
            "sof %0d cycles after the store", cycle - frame.store_cycle));
    end

    check(word.sof == (received[c][q] == 0), "sof flag");
    check(word.eof == last, "eof flag");
    check(!word.stomp, "stomp set on a local frame");
    check(int'(word.nbytes) == nbytes, $sformatf("nbytes %0d, expected %0d", word.nbytes, nbytes));
    check(int'(desc.length) == frame.length, $sformatf(
          "%s port %s length %0d, expected %0d",
          CLASS_NAME[c],
          PORT_NAME[q],
          desc.length,
          frame.length
          ));
    check(desc.ts_req == frame.ts_req && desc.ts_tag == frame.ts_tag, "time-stamp fields");
    check(int'(desc.seq) == frame.seq, $sformatf(
          "%s port %s seq %0d, expected %0d", CLASS_NAME[c], PORT_NAME[q], desc.seq, frame.seq));
    for (int b = 0; b < nbytes; b++) begin
      check(word.data[8*b+:8] == frame.data[base+b], $sformatf(
            "%s port %s seq %0d byte %0d", CLASS_NAME[c], PORT_NAME[q], frame.seq, base + b));
    end

    received[c][q]++;
    if (last) begin
      copy_skew(q, frame.seq);
      void'(expected[c][q].pop_front());
      received[c][q] = 0;
      release_frame(frame);
      delivered_total++;
    end
  endfunction

  // A receiver takes a copy whose sequence is 32 or more behind the newest
  // one it has seen from the node as out of its window.
  function automatic void copy_skew(int q, int seq);
    int skew;
    if (sent_any[1-q]) begin
      skew = seq_diff(seq, newest_sent[1-q]);
      if (skew > copy_skew_peak) copy_skew_peak = skew;
      check(skew < UNSENT_LIMIT, $sformatf(
            "port %s sent seq %0d, %0d behind seq %0d of port %s",
            PORT_NAME[q],
            seq,
            skew,
            newest_sent[1-q],
            PORT_NAME[1-q]
            ));
    end
    if (!sent_any[q] || seq_diff(newest_sent[q], seq) > 0) newest_sent[q] = seq;
    sent_any[q] = 1'b1;
  endfunction

  // a port that is down loses what it had not finished
  function automatic void port_down(int q);
    for (int c = 0; c < CLASS_COUNT; c++) begin
      while (expected[c][q].size() > 0) release_frame(expected[c][q].pop_front());
      received[c][q] = 0;
    end
  endfunction

  // the frame completed in the previous cycle is stored or dropped now
  function automatic void frame_end();
    int c;
    check(count.tx_stored == (end_pending && end_good), "tx_stored pulse");
    check(count.tx_drop_size == (end_pending && !end_good), "tx_drop_size pulse");
    if (!end_pending) return;
    end_pending = 1'b0;
    if (!end_good) begin
      dropped_total++;
      return;
    end
    end_frame.seq         = seq_model;
    end_frame.store_cycle = cycle;
    seq_model             = (seq_model + 1) % 65536;
    stored_total++;
    c = end_frame.express ? CLASS_EXP : CLASS_NRM;
    for (int q = 0; q < PORT_COUNT; q++) begin
      if (up[q]) begin
        end_frame.idle_store[q] = (expected[c][q].size() == 0);
        expected[c][q].push_back(end_frame);
        end_frame.refs++;
      end
    end
    if (end_frame.refs > 0) begin
      held_frames++;
      held_words[c] += words_of(end_frame.length);
    end else begin
      end_frame.release_cycle = cycle;
    end
    buffer_order[c].push_back(end_frame);
    distance_order[c].push_back(end_frame);
    unsent_delta[cycle+1] += 1;
    fill_delta[c][cycle+1] += words_of(end_frame.length);
  endfunction

  // Each buffer frees its oldest frame one cycle after the last port let it
  // go, one frame per cycle, and the status shows it two cycles later.
  function automatic void free_model();
    frame_t frame;
    for (int c = 0; c < CLASS_COUNT; c++) begin
      if (buffer_order[c].size() > 0 && buffer_order[c][0].refs == 0 &&
          buffer_order[c][0].release_cycle < cycle) begin
        frame = buffer_order[c].pop_front();
        frame.gone_cycle = cycle + 2;
        unsent_delta[cycle+2] -= 1;
        fill_delta[c][cycle+2] -= words_of(frame.length);
      end
    end
  endfunction

  // The distance runs from the oldest frame held in either buffer to the
  // sequence counter, and a freed frame leaves it with the fill.
  function automatic void status_model();
    if (unsent_delta.exists(cycle)) begin
      unsent_model += unsent_delta[cycle];
      unsent_delta.delete(cycle);
    end
    distance_model = 0;
    for (int c = 0; c < CLASS_COUNT; c++) begin
      int distance;
      while (distance_order[c].size() > 0 && distance_order[c][0].gone_cycle > 0 &&
             distance_order[c][0].gone_cycle <= cycle) begin
        void'(distance_order[c].pop_front());
      end
      distance = 0;
      if (distance_order[c].size() > 0) distance = seq_diff(distance_order[c][0].seq, seq_model);
      if (distance > distance_model) distance_model = distance;
    end
    if (distance_model > distance_peak) distance_peak = distance_model;
    check(distance_model <= UNSENT_LIMIT, $sformatf(
          "sequence distance %0d above %0d", distance_model, UNSENT_LIMIT));
    check(!tready || distance_model < UNSENT_LIMIT, $sformatf(
          "tready high at a sequence distance of %0d", distance_model));
    for (int c = 0; c < CLASS_COUNT; c++) begin
      if (fill_delta[c].exists(cycle)) begin
        fill_model[c] += fill_delta[c][cycle];
        fill_delta[c].delete(cycle);
      end
      check(fill_of[c] == fill_model[c], $sformatf(
            "%s fill %0d, expected %0d", CLASS_NAME[c], fill_of[c], fill_model[c]));
    end
    check(int'(unsent) == unsent_model, $sformatf("o_unsent %0d, expected %0d", unsent, unsent_model
          ));
  endfunction

  // host beats, rebuilt into frames from the bus alone
  function automatic void host_beat();
    int nbytes;
    bit first;
    bit rule;
    int c;
    longint admit_cycle_was;

    first = offer_first && tvalid && (beat_count == 0);
    c     = tuser[9] ? CLASS_EXP : CLASS_NRM;
    rule  = (distance_model < UNSENT_LIMIT) && (fill_of[c] <= BUFFER_WORDS[c] - ROOM_WORDS);

    // admission: the first eligible cycle that meets both rules
    if (first && cycle >= idle_from && admit_cycle < 0) begin
      if (rule) begin
        admit_cycle = cycle;
      end else if (distance_model >= UNSENT_LIMIT) begin
        held_seq_cycles++;
        if (unsent_model < UNSENT_LIMIT) held_few_unsent++;
      end else begin
        held_room_cycles++;
      end
    end

    if (!(tvalid && tready)) begin
      if (admit_cycle >= 0 && cycle - admit_cycle >= ADMIT_TO_BEAT_MAX)
        fail($sformatf("first beat not taken %0d cycles after admission", cycle - admit_cycle));
      return;
    end

    if (beat_count == 0) begin
      check(
          admit_cycle >= 0 && cycle - admit_cycle >= 1 && cycle - admit_cycle <= ADMIT_TO_BEAT_MAX,
          $sformatf("first beat in cycle %0d, admission due in cycle %0d", cycle, admit_cycle));
      check(cycle >= idle_from, "first beat before the intake is idle");
      admit_cycle_was = admit_cycle;
      admit_cycle     = -1;
      first_express   = tuser[9];
      first_ts_req    = tuser[8];
      first_ts_tag    = tuser[7:0];
      beat_keep_bad   = 1'b0;
      if (admit_cycle_was == reset_release) first_after_reset++;
    end else begin
      check(cycle - last_beat_cycle >= BEAT_GAP, "beats closer than two cycles");
      if (int'(cycle - last_beat_cycle) > beat_gap_peak)
        beat_gap_peak = int'(cycle - last_beat_cycle);
    end
    last_beat_cycle = cycle;
    beat_count++;

    if (!tlast) begin
      nbytes = 4;
    end else begin
      case (tkeep)
        4'b0001: nbytes = 1;
        4'b0011: nbytes = 2;
        4'b0111: nbytes = 3;
        4'b1111: nbytes = 4;
        default: begin
          nbytes        = 0;
          beat_keep_bad = 1'b1;
        end
      endcase
    end
    for (int b = 0; b < nbytes; b++) beat_bytes.push_back(tdata[8*b+:8]);

    if (tlast) begin
      end_frame = new();
      end_frame.data = beat_bytes;
      end_frame.length = beat_bytes.size();
      end_frame.express = first_express;
      end_frame.ts_req = first_ts_req;
      end_frame.ts_tag = first_ts_tag;
      end_frame.refs = 0;
      end_good = !beat_keep_bad && end_frame.length >= FRAME_MIN && end_frame.length <= FRAME_MAX;
      end_pending = 1'b1;
      beat_bytes.delete();
      beat_count = 0;
      idle_from  = cycle + 2;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
    end else begin
      status_model();
      check_status();
      free_model();
      frame_end();
      for (int c = 0; c < CLASS_COUNT; c++) begin
        for (int q = 0; q < PORT_COUNT; q++) begin
          if (valid_of[c][q] && ready_of[c][q]) port_word(c, q);
          if (!ready_of[c][q]) last_ready_low[c][q] = cycle;
        end
      end
      for (int q = 0; q < PORT_COUNT; q++) begin
        if (!up[q]) port_down(q);
      end
      host_beat();
    end
  end

  // ===========================================================================
  // Host driver
  // ===========================================================================

  // Signals change at the falling edge. A beat is taken at the rising edge
  // that ends a cycle in which tvalid and tready are high.
  task automatic drive_frame(input int length, input bit express, input int gap_pct,
                             input bit keep_bad, output bit aborted);
    int       beats;
    bit [7:0] tag;
    bit       ts_req;
    bit [1:0] reserved;

    aborted  = 1'b0;
    beats    = (length + 3) / 4;
    tag      = 8'($urandom);
    ts_req   = 1'($urandom);
    reserved = 2'($urandom);
    for (int beat = 0; beat < beats; beat++) begin
      while (gap_pct > 0 && int'($urandom_range(
          99
      )) < gap_pct) begin
        tvalid = 1'b0;
        @(negedge clk);
        if (!rst_n) begin
          aborted = 1'b1;
          return;
        end
      end
      tvalid      = 1'b1;
      offer_first = (beat == 0);
      tlast       = (beat == beats - 1);
      tdata       = $urandom;
      tuser       = {reserved, express, ts_req, tag};
      if (beat < beats - 1) begin
        tkeep = 4'($urandom);
      end else begin
        case (length - 4 * beat)
          1:       tkeep = 4'b0001;
          2:       tkeep = 4'b0011;
          3:       tkeep = 4'b0111;
          default: tkeep = 4'b1111;
        endcase
        if (keep_bad) tkeep = (4'($urandom_range(2)) == 0) ? 4'b0000 : 4'b0101;
      end
      while (!tready) begin
        @(negedge clk);
        if (!rst_n) begin
          tvalid      = 1'b0;
          offer_first = 1'b0;
          aborted     = 1'b1;
          return;
        end
      end
      @(negedge clk);
      if (!rst_n) begin
        tvalid      = 1'b0;
        offer_first = 1'b0;
        aborted     = (beat < beats - 1);
        return;
      end
    end
    tvalid      = 1'b0;
    offer_first = 1'b0;
  endtask

  function automatic int pick_length();
    int roll;
    roll = $urandom_range(99);
    if (roll < 55) return $urandom_range(FRAME_MIN, 128);
    if (roll < 80) return $urandom_range(129, FRAME_MAX);
    if (roll < 90) return $urandom_range(FRAME_MAX - 3, FRAME_MAX);
    if (roll < 95) return $urandom_range(FRAME_MIN, FRAME_MIN + 3);
    if (roll < 97) return $urandom_range(1, FRAME_MIN - 1);
    return $urandom_range(FRAME_MAX + 1, 2200);
  endfunction

  task automatic send_frames(input int frames, input int express_pct, input int gap_pct);
    bit aborted;
    for (int n = 0; n < frames; n++) begin
      while (!rst_n) @(negedge clk);
      drive_frame(pick_length(), int'($urandom_range(99)) < express_pct, gap_pct, $urandom_range(99
                  ) < 2, aborted);
    end
  endtask

  // ===========================================================================
  // Port side
  // ===========================================================================

  always @(negedge clk) begin
    for (int c = 0; c < CLASS_COUNT; c++) begin
      for (int q = 0; q < PORT_COUNT; q++) begin
        int pct;
        pct = (c == CLASS_NRM && nrm_ready_pct[q] >= 0) ? nrm_ready_pct[q] : ready_pct[q];
        ready_of[c][q] = (int'($urandom_range(99)) < pct) &&
            !(c == CLASS_NRM && express_first[q] && exp_queued[q]);
      end
    end
  end

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      @(negedge clk);
      waited++;
      if (held_frames == 0 && !end_pending && beat_count == 0) break;
    end
    check(held_frames == 0, $sformatf(
          "%0d frames not delivered after %0d cycles", held_frames, limit));
    repeat (8) @(negedge clk);
    check(unsent == '0, $sformatf("o_unsent %0d after the drain", unsent));
    check(exp_fill == '0 && nrm_fill == '0, $sformatf(
          "fill %0d and %0d after the drain", exp_fill, nrm_fill));
  endtask

  task automatic pulse_reset(input int edges);
    @(posedge clk);
    #0.2;
    rst_n = 1'b0;
    repeat (edges) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_basic();
    ready_pct = '{100, 100};
    send_frames(150, 30, 0);
    drain(20000);
  endtask

  task automatic test_random();
    ready_pct = '{70, 40};
    fork
      send_frames(500, 40, 30);
      begin
        repeat (6) begin
          repeat ($urandom_range(2000, 5000)) @(negedge clk);
          ready_pct[$urandom_range(1)] = $urandom_range(10, 100);
          up[$urandom_range(1)] = 1'b0;
          repeat ($urandom_range(50, 400)) @(negedge clk);
          up = 2'b11;
        end
      end
    join
    ready_pct = '{100, 100};
    drain(100000);
  endtask

  task automatic test_portdown();
    bit cut;
    bit aborted;
    ready_pct = '{60, 60};
    up        = 2'b01;
    send_frames(60, 40, 10);
    drain(40000);

    // port B comes up while frames arrive
    fork
      send_frames(80, 40, 10);
      begin
        repeat (1500) @(negedge clk);
        up[1] = 1'b1;
      end
    join
    drain(40000);

    // port A goes down in the middle of a long frame
    ready_pct = '{20, 100};
    cut       = 1'b0;
    fork
      send_frames(40, 0, 0);
      begin
        while (!cut) begin
          @(negedge clk);
          if (received[CLASS_NRM][0] > 4 && expected[CLASS_NRM][0].size() > 0 &&
              expected[CLASS_NRM][0][0].length > 200) begin
            up[0] = 1'b0;
            cut   = 1'b1;
          end
        end
        repeat (300) @(negedge clk);
        up[0] = 1'b1;
      end
    join
    check(cut, "no frame was cut on port A");
    ready_pct = '{100, 100};
    drain(40000);

    // short down and up pulses on port B around the stores of short frames
    ready_pct = '{100, 100};
    fork
      for (int n = 0; n < 200; n++)
      drive_frame($urandom_range(FRAME_MIN, 40), n % 2 == 0, 0, 0, aborted);
      repeat (3000) begin
        @(negedge clk);
        if ($urandom_range(3) == 0) up[1] = !up[1];
      end
    join
    up = 2'b11;
    drain(20000);

    // both ports down: frames are stored and freed at once
    up = 2'b00;
    send_frames(20, 50, 0);
    repeat (50) @(negedge clk);
    check(unsent == '0, "frames held while both ports are down");
    up = 2'b11;
    drain(1000);
  endtask

  task automatic test_holdoff();
    bit aborted;
    // unsent frames
    ready_pct = '{0, 0};
    fork
      for (int n = 0; n < 40; n++)
      drive_frame($urandom_range(FRAME_MIN, 60), n % 3 == 0, 0, 0, aborted);
      begin
        repeat (3000) @(negedge clk);
        check(int'(unsent) == UNSENT_LIMIT, $sformatf("o_unsent %0d while held", unsent));
        check(held_seq_cycles > 1000, "the host was not held off at 32 unsent frames");
        ready_pct = '{100, 100};
      end
    join
    drain(20000);

    // room in the express buffer
    ready_pct = '{0, 0};
    fork
      for (int n = 0; n < 4; n++) drive_frame(FRAME_MAX, 1'b1, 0, 0, aborted);
      begin
        repeat (3000) @(negedge clk);
        check(int'(exp_fill) == 2 * ROOM_WORDS, $sformatf("express fill %0d while held", exp_fill));
        check(held_room_cycles > 1000, "the host was not held off by the express room");
        ready_pct = '{100, 100};
      end
    join
    drain(20000);
  endtask

  // Frames stored while both ports hold stay in the buffers after port A has
  // sent them, and leave once port B has; then port B holds alone while the
  // host sends more frames than the sequence distance allows.
  task automatic test_release();
    bit aborted;
    int words[CLASS_COUNT];
    words     = '{0, 0};
    ready_pct = '{0, 0};
    for (int n = 0; n < 20; n++) begin
      drive_frame(100 + 4 * n, (n % 3) == 0, 0, 1'b0, aborted);
      if ((n % 3) == 0) words[CLASS_EXP] += 25 + n;
      else words[CLASS_NRM] += 25 + n;
    end
    repeat (100) @(negedge clk);
    check(held_frames == 20, $sformatf("stimulus: %0d frames held, expected 20", held_frames));
    check(int'(nrm_fill) == words[CLASS_NRM] && int'(exp_fill) == words[CLASS_EXP], $sformatf(
          "fill %0d and %0d with both ports held, expected %0d and %0d",
          nrm_fill,
          exp_fill,
          words[CLASS_NRM],
          words[CLASS_EXP]
          ));
    ready_pct[0] = 100;
    repeat (3000) @(negedge clk);
    check(int'(unsent) == 20, $sformatf("o_unsent %0d once port A has sent, expected 20", unsent));
    check(int'(nrm_fill) == words[CLASS_NRM] && int'(exp_fill) == words[CLASS_EXP],
          "a frame left its buffer before port B sent it");
    ready_pct[1] = 100;
    drain(20000);

    ready_pct = '{100, 0};
    fork
      for (int n = 0; n < 60; n++) drive_frame(FRAME_MIN + n, (n % 4) == 0, 0, 1'b0, aborted);
      begin
        repeat (4000) @(negedge clk);
        check(int'(unsent) == UNSENT_LIMIT, $sformatf("o_unsent %0d while port B held", unsent));
        ready_pct[1] = 100;
      end
    join
    drain(20000);
  endtask

  task automatic test_reset();
    ready_pct = '{80, 50};
    repeat (4) begin
      fork
        send_frames(120, 40, 0);
        begin
          repeat ($urandom_range(300, 3000)) @(negedge clk);
          pulse_reset($urandom_range(1, 4));
        end
      join
    end
    ready_pct = '{100, 100};
    drain(40000);
    check(first_after_reset >= 4, $sformatf(
          "%0d frames started right after a reset", first_after_reset));
  endtask

  // Port A reads a normal frame only while no express frame waits for it,
  // and then slowly, as a port that sends express frames first. Port B reads
  // everything. Express frames are freed as they leave, so the unsent frames
  // stay few, and the distance rule alone holds the host off.
  task automatic test_express();
    bit aborted;
    ready_pct     = '{100, 100};
    nrm_ready_pct = '{10, 100};
    express_first = '{1, 0};
    repeat (2) begin
      for (int n = 0; n < 4; n++) drive_frame($urandom_range(FRAME_MIN, 60), 1'b0, 0, 0, aborted);
      for (int n = 0; n < 100; n++) drive_frame($urandom_range(FRAME_MIN, 60), 1'b1, 0, 0, aborted);
    end
    nrm_ready_pct = '{-1, -1};
    express_first = '{0, 0};
    drain(20000);
    $display("MEASURE hsr_host_tx_held_by_distance_alone %0d cycles", held_few_unsent);
    check(held_few_unsent > 1000, $sformatf(
          "stimulus: the host was held off by the distance alone for %0d cycles", held_few_unsent));
    check(distance_peak == UNSENT_LIMIT, $sformatf(
          "stimulus: sequence distance reached %0d", distance_peak));
  endtask

  task automatic test_drop();
    bit aborted;
    int lengths [$];
    ready_pct = '{100, 90};
    lengths   = '{13, 14, 15, 1518, 1519, 1520, 1521, 2000, 1, 4, 4096, 16, 1517};
    foreach (lengths[n]) drive_frame(lengths[n], n % 2 == 1, 1, 0, aborted);
    drive_frame(100, 1'b0, 0, 1'b1, aborted);
    drive_frame(40, 1'b1, 0, 1'b1, aborted);
    drain(20000);
    check(dropped_total == 10, $sformatf("%0d frames dropped, expected 10", dropped_total));
    check(stored_total == 5, $sformatf("%0d frames stored, expected 5", stored_total));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    errors            = 0;
    checks            = 0;
    cycle             = 0;
    rst_n             = 1'b0;
    tvalid            = 1'b0;
    tdata             = '0;
    tkeep             = '0;
    tlast             = 1'b0;
    tuser             = '0;
    offer_first       = 1'b0;
    up                = 2'b11;
    ready_pct         = '{100, 100};
    nrm_ready_pct     = '{-1, -1};
    express_first     = '{0, 0};
    word_gap_peak     = 0;
    store_to_sof_peak = 0;
    beat_gap_peak     = 0;
    unsent_peak       = 0;
    distance_peak     = 0;
    copy_skew_peak    = 0;
    first_after_reset = 0;
    if (!$value$plusargs("test=%s", test)) test = "basic";

    repeat (4) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    @(negedge clk);

    case (test)
      "basic":    test_basic();
      "random":   test_random();
      "portdown": test_portdown();
      "holdoff":  test_holdoff();
      "reset":    test_reset();
      "release":  test_release();
      "drop":     test_drop();
      "express":  test_express();
      default:    fail($sformatf("unknown test %s", test));
    endcase

    check(stored_total > 0 || test == "unknown", "no frame was stored");
    $display("MEASURE hsr_host_tx_frames_stored %0d", stored_total);
    $display("MEASURE hsr_host_tx_frames_dropped %0d", dropped_total);
    $display("MEASURE hsr_host_tx_frames_delivered %0d", delivered_total);
    $display("MEASURE hsr_host_tx_unsent_peak %0d", unsent_peak);
    $display("MEASURE hsr_host_tx_distance_peak %0d", distance_peak);
    $display("MEASURE hsr_host_tx_copy_skew_max %0d", copy_skew_peak);
    if (test == "basic") begin
      $display("MEASURE hsr_host_tx_store_to_sof_max %0d cycles (limit %0d)", store_to_sof_peak,
               STORE_TO_SOF_MAX);
      $display("MEASURE hsr_host_tx_word_gap_max %0d cycles (limit %0d)", word_gap_peak,
               WORD_GAP_STEADY);
      check(word_gap_peak <= WORD_GAP_STEADY, "words more than four cycles apart with ready high");
      $display("MEASURE hsr_host_tx_beat_gap_max %0d cycles", beat_gap_peak);
      check(beat_gap_peak == BEAT_GAP,
            "beats of a frame offered back to back are not two cycles apart");
    end
    if (errors == 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
