// =============================================================================
// tb_hsr_host_rx.sv : unit testbench of tbr_hsr_host_rx
// =============================================================================

module tb_hsr_host_rx;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tb_hsr_host_rx_pkg::*;

  localparam longint WATCHDOG_CYCLES = 4_000_000;

  // spacing that tbr_gmii_rx keeps between end records and after a header
  localparam int END_SPACING = 32;
  localparam int SOF_AFTER_HDR = 9;

  localparam int DD_LAT = HSR_END_LAT;
  localparam int RING_WORDS = HOST_RING_WORDS;
  localparam int RING_FRAMES_MAX = 2 ** (HOST_RING_FRAMES_W - 1);

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                                             clk;
  logic                                                             rst_n;

  rx_word_t          [          PORT_N-1:0]                         rx_word;
  hsr_hdr_t          [          PORT_N-1:0]                         hdr;
  hsr_end_t          [          PORT_N-1:0]                         frame_end;
  logic              [          PORT_N-1:0]                         fwd_forwarded;
  hsr_end_req_t      [          PORT_N-1:0]                         end_req;
  hsr_host_verdict_t [          PORT_N-1:0]                         verdict;
  logic              [HOST_RING_FILL_W-1:0]                         headroom;

  logic                                                             tvalid;
  logic                                                             tready;
  logic              [     AXIS_DATA_W-1:0]                         tdata;
  logic              [     AXIS_KEEP_W-1:0]                         tkeep;
  logic                                                             tlast;

  logic              [          PORT_N-1:0][  HOST_RING_FILL_W-1:0] ring_fill;
  logic              [          PORT_N-1:0][HOST_RING_FRAMES_W-1:0] ring_frames;
  hsr_rx_count_t     [          PORT_N-1:0]                         count;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tbr_hsr_host_rx u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rx_word      (rx_word),
      .i_hdr          (hdr),
      .i_end          (frame_end),
      .i_fwd_forwarded(fwd_forwarded),
      .o_end_req      (end_req),
      .i_host_verdict (verdict),
      .i_headroom     (headroom),
      .o_axis_tvalid  (tvalid),
      .i_axis_tready  (tready),
      .o_axis_tdata   (tdata),
      .o_axis_tkeep   (tkeep),
      .o_axis_tlast   (tlast),
      .o_ring_fill    (ring_fill),
      .o_ring_frames  (ring_frames),
      .o_count        (count)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint cycle;
  int     checks;
  int     errors;
  string  test_name;

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  int gap_max;  // extra cycles between two words of a frame
  int burst_pct;  // frames whose words come back to back
  int frame_gap_min;  // extra cycles between frames
  int frame_gap_max;
  int meet_pct;  // frames that start next to the previous frame's verdict
  int bad_pct;
  int abort_pct;  // share of the bad frames that end with an abort
  int deliver_pct;
  int spurious_pct;  // deliver on a frame that the ring did not store
  int len_min;
  int len_max;
  int tready_mode;  // 0 high, 1 random, 2 long stalls, 3 low
  int tready_pct;
  int reset_cycles;  // reset cycles still to apply

  // ===========================================================================
  // Stimulus: receive streams, parse records, forward results, verdicts
  // ===========================================================================

  tb_frame frame_q[PORT_N][$];
  tb_frame cur[PORT_N];
  int cur_idx[PORT_N];
  longint last_e[PORT_N];
  longint last_h[PORT_N];
  longint start_min[PORT_N];
  tb_frame hdr_at[PORT_N][longint];
  tb_frame end_at[PORT_N][longint];
  hsr_host_verdict_t verdict_at[PORT_N][longint];
  tb_frame drv_frame[PORT_N];
  int drv_idx[PORT_N];
  int serial;
  int stall_left;

  function automatic void queue_frames(int port, int n);
    kind_e kind;
    for (int i = 0; i < n; i++) begin
      kind = KIND_GOOD;
      if (chance(bad_pct)) begin
        if (chance(abort_pct)) kind = KIND_ABORT;
        else begin
          case (rand_range(
              0, 3
          ))
            0:       kind = KIND_RUNT;
            1:       kind = KIND_CRC;
            2:       kind = KIND_RX_ER;
            default: kind = KIND_OVERSIZE;
          endcase
        end
      end
      frame_q[port].push_back(make_frame(port, serial++, kind, len_min, len_max));
    end
  endfunction

  function automatic void plan_frame(int port, longint start);
    tb_frame f;
    int      last;
    f = frame_q[port].pop_front();
    f.word_cyc.delete();
    f.word_cyc.push_back(start);
    last = f.words() - 1;
    for (int i = 1; i <= last; i++) begin
      f.word_cyc.push_back(f.word_cyc[i-1] + 1 + (chance(burst_pct) ? 0 : rand_range(0, gap_max)));
    end
    // the receive port holds an end word back to keep the end-record spacing
    if (f.word_cyc[last] < last_e[port] + END_SPACING)
      f.word_cyc[last] = last_e[port] + END_SPACING;
    last_h[port]                                = f.word_cyc[f.header_word()];
    last_e[port]                                = f.word_cyc[last];
    hdr_at[port][f.word_cyc[f.header_word()]+1] = f;
    end_at[port][f.word_cyc[last]+1]            = f;
    cur[port]                                   = f;
    cur_idx[port]                               = 0;
  endfunction

  // after a reset the next frame may start in the first cycle out of it
  function automatic void clear_stimulus(longint c);
    for (int port = 0; port < PORT_N; port++) begin
      cur[port] = null;
      hdr_at[port].delete();
      end_at[port].delete();
      verdict_at[port].delete();
      drv_frame[port] = null;
      last_e[port]    = -100;
      last_h[port]    = -100;
      start_min[port] = c + 1;
    end
  endfunction

  function automatic bit tready_next();
    case (tready_mode)
      0: return 1'b1;
      1: return chance(tready_pct);
      2: begin
        if (stall_left > 0) begin
          stall_left--;
          return 1'b0;
        end
        if (chance(2)) stall_left = rand_range(50, 2500);
        return chance(90);
      end
      default: return 1'b0;
    endcase
  endfunction

  // The next inputs are formed in module variables and applied by the clock
  // process, because one simulator evaluates a nonblocking assignment inside
  // a function with the values of its locals at the end of the time step.
  logic                           rst_nxt;
  logic                           tready_nxt;
  rx_word_t          [PORT_N-1:0] word_nxt;
  hsr_hdr_t          [PORT_N-1:0] hdr_nxt;
  hsr_end_t          [PORT_N-1:0] end_nxt;
  logic              [PORT_N-1:0] fwd_nxt;
  hsr_host_verdict_t [PORT_N-1:0] verdict_nxt;

  function automatic void drive(longint c);
    word_nxt    = '0;
    hdr_nxt     = '0;
    end_nxt     = '0;
    fwd_nxt     = '0;
    verdict_nxt = '0;
    if (reset_cycles > 0) begin
      reset_cycles--;
      clear_stimulus(c);
      rst_nxt    = 1'b0;
      tready_nxt = tready_next();
      return;
    end
    rst_nxt    = 1'b1;
    // a transfer may be offered in the first cycle after a reset
    tready_nxt = !rst_n ? 1'b1 : tready_next();
    for (int port = 0; port < PORT_N; port++) begin
      if (cur[port] == null && frame_q[port].size() != 0 && c >= start_min[port]) begin
        plan_frame(port, c);
      end
      drv_frame[port] = null;
      if (cur[port] != null && cur[port].word_cyc[cur_idx[port]] == c) begin
        word_nxt[port]  = cur[port].word(cur_idx[port]);
        drv_frame[port] = cur[port];
        drv_idx[port]   = cur_idx[port];
        cur_idx[port]++;
        if (word_nxt[port].eof) cur[port] = null;
      end

      if (hdr_at[port].exists(c)) begin
        hdr_nxt[port] = hdr_at[port][c].hdr_record();
        hdr_at[port].delete(c);
      end

      fwd_nxt[port] = 1'($urandom);
      if (end_at[port].exists(c)) begin
        end_nxt[port] = end_at[port][c].end_record();
        fwd_nxt[port] = end_at[port][c].forwarded;
        end_at[port].delete(c);
      end

      if (verdict_at[port].exists(c)) begin
        verdict_nxt[port] = verdict_at[port][c];
        verdict_at[port].delete(c);
      end
    end
  endfunction

  // duplicate-discard stand-in: decides from the request alone
  function automatic void schedule_verdict(int port, longint n, hsr_end_req_t req);
    hsr_host_verdict_t v;
    v         = '0;
    v.valid   = 1'b1;
    v.deliver = req.good && req.to_host && req.stored && chance(deliver_pct);
    if (!req.stored && chance(spurious_pct)) v.deliver = 1'b1;
    v.dup = req.access && req.good && req.to_host && req.stored && !v.deliver;
    verdict_at[port][n+DD_LAT] = v;
  endfunction

  // ===========================================================================
  // Reference model of the rings, from the unit's specification
  // ===========================================================================

  longint              m_base         [PORT_N];
  longint              m_rel          [PORT_N];
  int                  m_frames       [PORT_N];
  bit                  m_pend         [PORT_N];
  longint              m_pend_v       [PORT_N];
  longint              m_last_v       [PORT_N];
  host_pkt             m_pend_pkt     [PORT_N];
  bit                  m_cand         [PORT_N];
  int                  m_written      [PORT_N];
  hsr_end_req_t        m_req_at       [PORT_N] [longint];
  bit                  m_drop_at      [PORT_N] [longint];
  bit                  m_deliv_at     [PORT_N] [longint];
  host_pkt             m_exp_q        [     $];
  int                  m_beat;
  bit                  m_stall;
  logic         [36:0] m_stall_beat;

  // figures
  int                  n_ends;
  int                  n_delivered;
  int                  n_drops;
  int                  n_busy_drops;
  int                  n_room_drops;
  int                  n_meet_written;
  int                  n_spurious;
  int                  n_resets;
  int                  n_beats;
  longint              max_fill;

  function automatic void model_reset();
    for (int port = 0; port < PORT_N; port++) begin
      m_base[port]    = 0;
      m_rel[port]     = 0;
      m_frames[port]  = 0;
      m_pend[port]    = 1'b0;
      m_last_v[port]  = -100;
      m_cand[port]    = 1'b0;
      m_written[port] = 0;
      m_req_at[port].delete();
      m_drop_at[port].delete();
      m_deliv_at[port].delete();
    end
    m_exp_q.delete();
    m_beat  = 0;
    m_stall = 1'b0;
  endfunction

  function automatic void model_word(int port, longint n, tb_frame f, int idx);
    rx_word_t     w;
    bit           kept;
    longint       fill;
    hsr_end_req_t req;
    w = f.word(idx);
    if (idx == 0) begin
      m_written[port] = 0;
      m_cand[port]    = !(m_pend[port] && n <= m_pend_v[port]);
      if (m_cand[port] && n <= m_last_v[port] + 2) n_meet_written++;
      if (!m_cand[port] && f.good() && f.for_host()) n_busy_drops++;
    end

    // the word is written when it fits behind the release position
    if (f.ring_word(idx) && m_cand[port]) begin
      if (m_base[port] + HEADER_BEATS + m_written[port] - m_rel[port] < RING_WORDS) begin
        m_written[port]++;
      end else begin
        m_cand[port] = 1'b0;
        if (f.good() && f.for_host()) n_room_drops++;
      end
    end
    fill = m_base[port] + HEADER_BEATS + m_written[port] - m_rel[port];
    if (fill > max_fill) max_fill = fill;

    if (!w.eof) return;
    n_ends++;
    kept = f.good() && f.for_host() && m_cand[port] && (m_written[port] != 0) &&
           (m_frames[port] < RING_FRAMES_MAX) && (fill <= longint'(headroom));
    if (kept) begin
      m_pend[port]     = 1'b1;
      m_pend_v[port]   = n + 2 + DD_LAT;
      m_pend_pkt[port] = make_pkt(f);
    end
    if (f.good() && f.for_host() && !kept) begin
      m_drop_at[port][n+2] = 1'b1;
      n_drops++;
    end

    req.valid           = 1'b1;
    req.access          = f.access();
    req.good            = f.good();
    req.forwarded       = f.forwarded;
    req.to_host         = f.to_host;
    req.stored          = kept || !f.for_host();
    req.src             = f.src;
    req.seq             = f.seq;
    m_req_at[port][n+2] = req;

    // the next frame starts after a gap, sometimes next to this frame's verdict
    start_min[port]     = n + 1 + rand_range(frame_gap_min, frame_gap_max);
    if (m_pend[port] && chance(meet_pct)) start_min[port] = m_pend_v[port] + rand_range(-2, 2);
    if (start_min[port] < last_h[port] + SOF_AFTER_HDR)
      start_min[port] = last_h[port] + SOF_AFTER_HDR;
    if (start_min[port] < n + 1) start_min[port] = n + 1;
  endfunction

  function automatic void model_verdict(int port, longint n, hsr_host_verdict_t v);
    if (!(m_pend[port] && m_pend_v[port] == n)) begin
      if (v.deliver) n_spurious++;
      return;
    end
    m_pend[port]   = 1'b0;
    m_last_v[port] = n;
    if (!v.deliver) return;
    m_frames[port]++;
    m_base[port] += HEADER_BEATS + (m_pend_pkt[port].beats.size() - HEADER_BEATS);
    m_exp_q.push_back(m_pend_pkt[port]);
    m_deliv_at[port][n+2] = 1'b1;
    n_delivered++;
  endfunction

  function automatic void model_beat();
    host_pkt        p;
    bit             last;
    logic    [ 3:0] keep;
    logic    [31:0] mask;
    if (m_exp_q.size() == 0) begin
      fail("beat with no committed frame waiting");
      return;
    end
    p    = m_exp_q[0];
    last = m_beat == p.beats.size() - 1;
    keep = (last && m_beat >= HEADER_BEATS) ? p.last_keep : 4'hF;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{keep[b]}};
    check((tdata & mask) == p.beats[m_beat], $sformatf(
          "frame %0d port %0d beat %0d: data %08h, expected %08h",
          p.serial,
          p.port,
          m_beat,
          tdata,
          p.beats[m_beat]
          ));
    check(tkeep == keep, $sformatf(
          "frame %0d beat %0d: tkeep %h, expected %h", p.serial, m_beat, tkeep, keep));
    check(tlast == last, $sformatf("frame %0d beat %0d: tlast %0b", p.serial, m_beat, tlast));
    m_rel[p.port]++;
    n_beats++;
    m_beat++;
    if (last) begin
      m_frames[p.port]--;
      void'(m_exp_q.pop_front());
      m_beat = 0;
    end
  endfunction

  // ===========================================================================
  // Checks of every cycle
  // ===========================================================================

  logic rst_prev;

  function automatic void observe(longint n);
    hsr_end_req_t exp_req;
    bit           exp_drop;
    bit           exp_deliv;

    if (!rst_prev && n != 0) begin
      check(!tvalid, "tvalid high after a reset edge");
    end
    if (!rst_n) begin
      model_reset();
      return;
    end

    // AXI4-Stream: a stalled beat stays, and every beat is expected
    if (m_stall) begin
      check(tvalid && ({tdata, tkeep, tlast} == m_stall_beat), "stalled beat changed or dropped");
    end
    m_stall      = tvalid && !tready;
    m_stall_beat = {tdata, tkeep, tlast};
    if (tvalid && tready) model_beat();

    for (int port = 0; port < PORT_N; port++) begin
      if (drv_frame[port] != null) model_word(port, n, drv_frame[port], drv_idx[port]);
    end
    for (int port = 0; port < PORT_N; port++) begin
      if (verdict[port].valid) model_verdict(port, n, verdict[port]);
    end

    for (int port = 0; port < PORT_N; port++) begin
      if (m_req_at[port].exists(n)) begin
        exp_req = m_req_at[port][n];
        m_req_at[port].delete(n);
        check(end_req[port].valid, $sformatf("port %0d: no frame-end request", port));
        check(end_req[port] == exp_req, $sformatf(
              "port %0d: request %p, expected %p", port, end_req[port], exp_req));
      end else begin
        check(!end_req[port].valid, $sformatf("port %0d: request with no end record", port));
      end
      if (end_req[port].valid) schedule_verdict(port, n, end_req[port]);

      exp_drop  = m_drop_at[port].exists(n);
      exp_deliv = m_deliv_at[port].exists(n);
      if (exp_drop) m_drop_at[port].delete(n);
      if (exp_deliv) m_deliv_at[port].delete(n);
      check(count[port].ring_drop == exp_drop, $sformatf(
            "port %0d: ring_drop %0b, expected %0b", port, count[port].ring_drop, exp_drop));
      check(count[port].delivered == exp_deliv, $sformatf(
            "port %0d: delivered %0b, expected %0b", port, count[port].delivered, exp_deliv));
    end
  endfunction

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      observe(cycle);
      rst_prev = rst_n;
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
      drive(cycle);
      rst_n         <= rst_nxt;
      tready        <= tready_nxt;
      rx_word       <= word_nxt;
      hdr           <= hdr_nxt;
      frame_end     <= end_nxt;
      fwd_forwarded <= fwd_nxt;
      verdict       <= verdict_nxt;
    end
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  function automatic bit traffic_done();
    for (int port = 0; port < PORT_N; port++) begin
      if (frame_q[port].size() != 0 || cur[port] != null) return 1'b0;
      if (end_at[port].size() != 0 || verdict_at[port].size() != 0) return 1'b0;
      if (m_pend[port] || m_req_at[port].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_traffic();
    while (!traffic_done()) @(posedge clk);
    wait_cycles(4);
  endtask

  // take every committed frame and check that the rings are empty
  task automatic drain();
    int mode;
    mode        = tready_mode;
    tready_mode = 0;
    wait_traffic();
    while (m_exp_q.size() != 0) @(posedge clk);
    wait_cycles(4);
    for (int port = 0; port < PORT_N; port++) begin
      check(ring_fill[port] == '0, $sformatf(
            "port %0d: fill %0d after draining", port, ring_fill[port]));
      check(ring_frames[port] == '0, $sformatf(
            "port %0d: %0d frames after draining", port, ring_frames[port]));
      check(m_base[port] == m_rel[port], $sformatf("port %0d: model ring not empty", port));
    end
    check(!tvalid, "tvalid with no frame committed");
    tready_mode = mode;
  endtask

  task automatic run_traffic(int frames_per_port);
    for (int port = 0; port < PORT_N; port++) queue_frames(port, frames_per_port);
    wait_traffic();
  endtask

  task automatic set_defaults();
    gap_max       = 3;
    burst_pct     = 10;
    frame_gap_min = 0;
    frame_gap_max = 150;
    meet_pct      = 10;
    bad_pct       = 10;
    abort_pct     = 30;
    deliver_pct   = 75;
    spurious_pct  = 3;
    len_min       = 64;
    len_max       = HSR_FRAME_MAX;
    tready_mode   = 1;
    tready_pct    = 80;
    headroom      = HOST_RING_FILL_W'(rand_range(1200, 3700));
  endtask

  task automatic test_random();
    for (int round = 0; round < 6; round++) begin
      tready_mode = rand_range(0, 2);
      tready_pct  = rand_range(30, 100);
      headroom    = HOST_RING_FILL_W'(rand_range(1200, 3700));
      run_traffic(60);
    end
    drain();
  endtask

  // the host takes nothing while the rings fill, first to the headroom, then
  // to the end of the ring
  task automatic test_full();
    int limits[3];
    limits[0] = 1500;
    limits[1] = RING_WORDS;
    limits[2] = 2 ** HOST_RING_FILL_W - 1;
    for (int step = 0; step < 3; step++) begin
      headroom      = HOST_RING_FILL_W'(limits[step]);
      bad_pct       = 0;
      tready_mode   = 3;
      frame_gap_min = DD_LAT + 4;
      frame_gap_max = DD_LAT + 40;
      len_min       = 400;
      meet_pct      = 0;
      deliver_pct   = 90;
      run_traffic(60);
      for (int port = 0; port < PORT_N; port++) begin
        check(ring_fill[port] == HOST_RING_FILL_W'(m_base[port] - m_rel[port]), $sformatf(
              "port %0d: fill %0d with the host stalled, expected %0d",
              port,
              ring_fill[port],
              m_base[port] - m_rel[port]
              ));
        check(ring_frames[port] == HOST_RING_FRAMES_W'(m_frames[port]), $sformatf(
              "port %0d: %0d frames with the host stalled, expected %0d",
              port,
              ring_frames[port],
              m_frames[port]
              ));
      end
      tready_mode = 2;
      drain();
    end
    set_defaults();
    run_traffic(40);
    drain();
  endtask

  // frames that end exactly at the headroom and one word past it
  task automatic test_headroom();
    tb_frame f;
    int      port;
    longint  need;
    tready_mode = 3;
    deliver_pct = 100;
    meet_pct    = 0;
    for (int i = 0; i < 120; i++) begin
      port      = rand_range(0, PORT_N - 1);
      f         = make_frame(port, serial++, KIND_GOOD, 64, HSR_FRAME_MAX);
      f.to_host = 1'b1;
      f.accept  = 1'b1;
      f.own_src = 1'b0;
      need      = m_base[port] - m_rel[port] + HEADER_BEATS;
      for (int idx = 0; idx < f.words(); idx++) need += f.ring_word(idx);
      headroom = HOST_RING_FILL_W'(need - rand_range(0, 1));
      frame_q[port].push_back(f);
      wait_traffic();
      if (m_base[port] - m_rel[port] > 3000 || chance(10)) drain();
    end
    drain();
  endtask

  task automatic test_abort();
    bad_pct   = 60;
    abort_pct = 60;
    run_traffic(200);
    drain();
  endtask

  task automatic test_meet();
    meet_pct      = 80;
    bad_pct       = 0;
    deliver_pct   = 85;
    frame_gap_max = 30;
    run_traffic(200);
    drain();
  endtask

  task automatic test_burst();
    burst_pct     = 100;
    gap_max       = 0;
    frame_gap_max = 4;
    run_traffic(150);
    drain();
  endtask

  // core resets in mid-traffic, each followed by a cycle with tready high
  task automatic test_reset();
    for (int round = 0; round < 8; round++) begin
      tready_mode = rand_range(0, 2);
      for (int port = 0; port < PORT_N; port++) queue_frames(port, 40);
      wait_cycles(rand_range(200, 6000));
      reset_cycles = rand_range(1, 4);
      n_resets++;
      while (reset_cycles != 0) @(posedge clk);
      wait_cycles(rand_range(2, 3000));
      for (int port = 0; port < PORT_N; port++) frame_q[port].delete();
      wait_traffic();
    end
    run_traffic(40);
    drain();
  endtask

  initial begin
    rst_n         = 1'b0;
    rst_prev      = 1'b0;
    rx_word       = '0;
    hdr           = '0;
    frame_end     = '0;
    fwd_forwarded = '0;
    verdict       = '0;
    tready        = 1'b0;
    checks        = 0;
    errors        = 0;
    serial        = 0;
    stall_left    = 0;
    reset_cycles  = 4;
    clear_stimulus(0);
    model_reset();
    set_defaults();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    while (reset_cycles != 0) @(posedge clk);
    wait_cycles(4);

    case (test_name)
      "random": test_random();
      "full": test_full();
      "abort": test_abort();
      "headroom": test_headroom();
      "meet": test_meet();
      "burst": test_burst();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("MEASURE hsr_host_rx_%s_ends %0d", test_name, n_ends);
    $display("MEASURE hsr_host_rx_%s_delivered %0d", test_name, n_delivered);
    $display("MEASURE hsr_host_rx_%s_ring_drops %0d", test_name, n_drops);
    $display("MEASURE hsr_host_rx_%s_busy_drops %0d", test_name, n_busy_drops);
    $display("MEASURE hsr_host_rx_%s_room_drops %0d", test_name, n_room_drops);
    $display("MEASURE hsr_host_rx_%s_written_next_to_verdict %0d", test_name, n_meet_written);
    $display("MEASURE hsr_host_rx_%s_ignored_delivers %0d", test_name, n_spurious);
    $display("MEASURE hsr_host_rx_%s_resets %0d", test_name, n_resets);
    $display("MEASURE hsr_host_rx_%s_max_fill %0d", test_name, max_fill);
    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
