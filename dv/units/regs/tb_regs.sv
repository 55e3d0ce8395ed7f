// =============================================================================
// tb_regs.sv : unit testbench of tbr_regs
// =============================================================================

module tb_regs;

  import tbr_pkg::*;
  import tb_regs_pkg::*;

  localparam longint WATCHDOG_CYCLES = 600_000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                clk;
  logic                                rst_n;

  logic                                awvalid;
  logic                                awready;
  logic        [AXIL_ADDR_W-1:0]       awaddr;
  logic                                wvalid;
  logic                                wready;
  logic        [           31:0]       wdata;
  logic        [            3:0]       wstrb;
  logic                                bvalid;
  logic                                bready;
  logic        [            1:0]       bresp;
  logic                                arvalid;
  logic                                arready;
  logic        [AXIL_ADDR_W-1:0]       araddr;
  logic                                rvalid;
  logic                                rready;
  logic        [           31:0]       rdata;
  logic        [            1:0]       rresp;

  logic                                tvalid;
  logic                                tready;
  logic        [           31:0]       tdata;
  logic        [            3:0]       tkeep;
  logic                                tlast;

  cfg_req_t    [     UNIT_N-1:1]       cfg_req;
  cfg_rsp_t    [     UNIT_N-1:1]       cfg_rsp;
  rx_word_t    [     PORT_N-1:0]       rx_word;
  rx_end_t     [     PORT_N-1:0]       rx_end;
  cls_result_t [     PORT_N-1:0]       cls;
  dd_req_t     [     PORT_N-1:0]       dd_req;
  dd_verdict_t [     PORT_N-1:0]       verdict;
  logic        [     PORT_N-1:0][15:0] phy_delay;
  logic        [      IRQ_N-1:0]       irq_in;
  logic                                irq_out;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tbr_regs u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (wstrb),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (araddr),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_axis_tvalid (tvalid),
      .i_axis_tready (tready),
      .o_axis_tdata  (tdata),
      .o_axis_tkeep  (tkeep),
      .o_axis_tlast  (tlast),
      .o_cfg         (cfg_req),
      .i_cfg         (cfg_rsp),
      .i_rx_word     (rx_word),
      .i_rx_end      (rx_end),
      .i_cls         (cls),
      .o_dd_req      (dd_req),
      .i_verdict     (verdict),
      .o_phy_delay_ns(phy_delay),
      .i_irq         (irq_in),
      .o_irq         (irq_out)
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

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  int          tready_pct;
  int          dd_lat_min;
  int          dd_lat_max;
  int          sync_pct;
  int          dd_reject_pct;
  int          cfg_lat_max;
  int          axi_delay_max;
  int          model_headroom;
  bit          stream_hold;

  // ===========================================================================
  // Stream drivers: words, end records, classification results, verdicts
  // ===========================================================================

  rx_frame     frame_q        [PORT_N] [$];
  rx_frame     cur_frame      [PORT_N];
  longint      word_cyc       [PORT_N] [$];
  int          word_idx       [PORT_N];
  longint      last_eof       [PORT_N];
  cls_result_t cls_sched      [PORT_N] [longint];
  dd_verdict_t verdict_sched  [PORT_N] [longint];
  longint      last_vcyc      [PORT_N];
  int          frame_serial;

  function automatic void plan_frame(int port, longint start);
    rx_frame frame;
    int      words;
    int      hdr_word;
    longint  result_cyc;
    frame = cur_frame[port];
    words = frame.words();
    word_cyc[port].delete();
    word_cyc[port].push_back(start);
    for (int i = 1; i < words; i++) begin
      word_cyc[port].push_back(word_cyc[port][i-1] + 1 + rand_range(0, frame.word_gap_max));
    end
    hdr_word = 4;
    if (words > 5) begin
      result_cyc = word_cyc[port][hdr_word] + rand_range(1, CLS_LAT_MAX);
      if (result_cyc > word_cyc[port][words-1]) result_cyc = word_cyc[port][words-1];
    end else begin
      result_cyc = word_cyc[port][words-1] + rand_range(1, CLS_LAT_MAX);
    end
    while (cls_sched[port].exists(result_cyc)) result_cyc++;
    cls_sched[port][result_cyc] = frame.cls;
    word_idx[port]              = 0;
  endfunction

  function automatic void drive_next(longint next_cyc);
    rx_word_t word;
    rx_end_t  rec;
    for (int port = 0; port < PORT_N; port++) begin
      word = '0;
      rec  = '0;
      if ((cur_frame[port] == null) && (frame_q[port].size() != 0) && !stream_hold) begin
        if (next_cyc >= last_eof[port] + 1 + frame_q[port][0].gap_before) begin
          cur_frame[port] = frame_q[port].pop_front();
          plan_frame(port, next_cyc);
        end
      end
      if ((cur_frame[port] != null) && (word_cyc[port][word_idx[port]] == next_cyc)) begin
        word = cur_frame[port].word(word_idx[port]);
        if (word.eof) begin
          rec             = cur_frame[port].end_record();
          last_eof[port]  = next_cyc;
          cur_frame[port] = null;
        end
        word_idx[port]++;
      end
      rx_word[port] <= word;
      rx_end[port]  <= rec;
      if (cls_sched[port].exists(next_cyc)) begin
        cls[port] <= cls_sched[port][next_cyc];
        cls_sched[port].delete(next_cyc);
      end else begin
        cls[port] <= '0;
      end
      if (verdict_sched[port].exists(next_cyc)) begin
        verdict[port] <= verdict_sched[port][next_cyc];
        verdict_sched[port].delete(next_cyc);
      end else begin
        verdict[port] <= '0;
      end
    end
  endfunction

  // ===========================================================================
  // Duplicate-discard stand-in: decides from the request alone
  // ===========================================================================

  bit dd_recorded[logic [63:0]];

  function automatic dd_verdict_t dd_decide(int port, dd_req_t req);
    dd_verdict_t        v;
    logic        [63:0] key;
    // fields that only a PRP verdict defines carry noise otherwise
    v           = '0;
    v.valid     = 1'b1;
    v.lan_id    = 4'($urandom);
    v.seq       = 16'($urandom);
    v.wrong_lan = 1'($urandom);
    if (!req.good) return v;
    v.prp = req.trailer[15:0] == PRP_SUFFIX;
    if (v.prp) begin
      v.lan_id    = req.trailer[31:28];
      v.seq       = req.trailer[47:32];
      v.wrong_lan = req.trailer[31:28] != ((port == PORT_A) ? LAN_ID_A : LAN_ID_B);
    end
    if (v.prp) begin
      key = {req.src, req.trailer[47:32]};
      if (dd_recorded.exists(key)) begin
        v.host_accept = 1'b0;
      end else begin
        v.host_accept = 1'b1;
        if (req.stored) dd_recorded[key] = 1'b1;
      end
    end else begin
      v.host_accept = !chance(dd_reject_pct);
    end
    v.sub_accept = v.host_accept;
    return v;
  endfunction

  function automatic void dd_schedule(int port, dd_req_t req);
    longint lo;
    longint at;
    int     other;
    other = 1 - port;
    lo    = (last_vcyc[port] + 1 > cycle + 1) ? last_vcyc[port] + 1 : cycle + 1;
    at    = cycle + rand_range(dd_lat_min, dd_lat_max);
    if (at < lo) at = lo;
    if (chance(sync_pct)) begin
      for (longint cyc = lo; cyc <= cycle + DD_LAT_MAX; cyc++) begin
        if (verdict_sched[other].exists(cyc)) begin
          at = cyc;
          break;
        end
      end
    end
    verdict_sched[port][at] = dd_decide(port, req);
    last_vcyc[port]         = at;
  endfunction

  // ===========================================================================
  // Reference model of the host receive buffer (cycle level, from the spec)
  // ===========================================================================

  typedef struct {
    bit           kept;
    int           length;
    tstamp_t      ts;
    cls_result_t  cls;
    byte unsigned bytes[$];
  } req_rec_t;

  // receive side
  bit                  m_in_frame   [PORT_N];
  bit                  m_cand       [PORT_N];
  bit                  m_wrote      [PORT_N];
  int                  m_kw         [PORT_N];
  byte unsigned        m_bytes      [PORT_N] [         $];
  bit                  m_cls_seen   [PORT_N];
  cls_result_t         m_cls_latest [PORT_N];

  // ring state
  bit                  m_pend       [PORT_N];
  bit                  m_decided    [PORT_N];
  int                  m_decided_sz [PORT_N];
  int                  m_hdr_rem    [PORT_N];
  bit                  m_data_wr    [PORT_N];
  int                  m_base       [PORT_N];
  int                  m_frames     [PORT_N];
  req_rec_t            m_req_q      [PORT_N] [         $];
  dd_verdict_t         m_verdict_r  [PORT_N];
  bit                  m_exp_req_v  [PORT_N];
  dd_req_t             m_exp_req    [PORT_N];

  // observed results
  int                  m_count      [PORT_N] [N_COUNTERS];
  bit                  m_ts_seen    [PORT_N];
  tstamp_t             m_ts         [PORT_N];
  bit                  m_drop_flag;
  host_frame           m_expect_q   [     $];
  int                  m_beat;
  int                  m_frames_out;
  int                  m_busy_drops;
  int                  m_hdr_waits;
  int                  m_same_cycle;
  longint              m_advance    [PORT_N];
  int                  m_max_fill   [PORT_N];
  bit                  m_stall_r;
  logic         [36:0] m_stall_beat;

  localparam cls_result_t CLS_MISS_MODEL = '{
      valid: 1'b1,
      hit: 1'b0,
      entry: '0,
      to_host: 1'b1,
      express: 1'b0,
      tclass: '0,
      sub_valid: 1'b0,
      sub: '0
  };

  function automatic void model_reset();
    for (int port = 0; port < PORT_N; port++) begin
      m_in_frame[port] = 1'b0;
      m_cand[port]     = 1'b0;
      m_wrote[port]    = 1'b0;
      m_kw[port]       = 0;
      m_bytes[port].delete();
      m_cls_seen[port] = 1'b0;
      m_pend[port]     = 1'b0;
      m_decided[port]  = 1'b0;
      m_hdr_rem[port]  = 0;
      m_data_wr[port]  = 1'b0;
      m_base[port]     = 0;
      m_frames[port]   = 0;
      m_req_q[port].delete();
      m_verdict_r[port] = '0;
      m_exp_req_v[port] = 1'b0;
      m_ts_seen[port]   = 1'b0;
      m_advance[port]   = 0;
      m_max_fill[port]  = 0;
      for (int idx = 0; idx < N_COUNTERS; idx++) m_count[port][idx] = 0;
      verdict_sched[port].delete();
      last_vcyc[port] = 0;
    end
    m_drop_flag = 1'b0;
    m_expect_q.delete();
    m_beat    = 0;
    m_stall_r = 1'b0;
    dd_recorded.delete();
  endfunction

  function automatic host_frame make_host_frame(int port, req_rec_t rec, dd_verdict_t v);
    host_frame        frame;
    int               host_len;
    logic      [31:0] word;
    bit               prp;
    prp      = v.prp;
    host_len = rec.length - 4 - (prp ? 6 : 0);
    if (host_len < 0) host_len = 0;
    frame      = new();
    frame.port = port;
    frame.beats.push_back({
                          4'b0,
                          rec.cls.hit,
                          prp && v.wrong_lan,
                          prp ? v.lan_id : 4'h0,
                          rec.cls.tclass,
                          rec.cls.express,
                          prp,
                          1'(port),
                          16'(host_len)
                          });
    frame.beats.push_back({10'b0, rec.cls.hit ? rec.cls.entry : 6'h0, prp ? v.seq : 16'h0});
    frame.beats.push_back({2'b0, rec.ts.ns});
    frame.beats.push_back(rec.ts.sec[31:0]);
    for (int i = 0; i < host_len; i += 4) begin
      word = '0;
      for (int b = 0; b < 4; b++) if (i + b < host_len) word[8*b+:8] = rec.bytes[i+b];
      frame.beats.push_back(word);
    end
    case (host_len % 4)
      1:       frame.last_keep = 4'h1;
      2:       frame.last_keep = 4'h3;
      3:       frame.last_keep = 4'h7;
      default: frame.last_keep = 4'hF;
    endcase
    if (host_len == 0) frame.last_keep = 4'hF;
    return frame;
  endfunction

  function automatic int frame_size(req_rec_t rec, bit prp);
    int host_len;
    host_len = rec.length - 4 - (prp ? 6 : 0);
    if (host_len < 0) host_len = 0;
    return HEADER_WORDS + (host_len + 3) / 4;
  endfunction

  function automatic void model_port(int port, output int base_add, output int frames_add);
    rx_word_t    w;
    rx_end_t     e;
    cls_result_t c;
    dd_verdict_t v;
    bit          pend0;
    int          hdr0;
    int          base0;
    int          frames0;
    bit          frame_on;
    bit          sof_now;
    bit          write;
    bit          has_data;
    int          pos_used;
    bit          cls_this;
    cls_result_t eff;
    bit          good;
    bit          room_ok;
    bit          hr_ok;
    bit          kept;
    req_rec_t    rec;
    int          size;

    w          = rx_word[port];
    e          = rx_end[port];
    c          = cls[port];
    v          = m_verdict_r[port];
    pend0      = m_pend[port];
    hdr0       = m_hdr_rem[port];
    base0      = m_base[port];
    frames0    = m_frames[port];
    base_add   = 0;
    frames_add = 0;

    // header writer: a word in each cycle without a data write
    if ((hdr0 > 0) && !m_data_wr[port]) m_hdr_rem[port]--;

    // an accepted frame waiting for the header writer
    if (m_decided[port] && (hdr0 == 0)) begin
      base_add        = m_decided_sz[port];
      m_hdr_rem[port] = HEADER_WORDS;
      m_pend[port]    = 1'b0;
      m_decided[port] = 1'b0;
    end

    // verdict registered in the previous cycle
    if (v.valid) begin
      check(m_req_q[port].size() != 0, $sformatf("port %0d: verdict without request", port));
      if (m_req_q[port].size() != 0) begin
        rec = m_req_q[port].pop_front();
        if (rec.kept) begin
          if (v.host_accept) begin
            m_expect_q.push_back(make_host_frame(port, rec, v));
            m_count[port][v.prp?C_PRP : C_NON_PRP]++;
            frames_add++;
            size = frame_size(rec, v.prp);
            if (hdr0 == 0) begin
              base_add        = size;
              m_hdr_rem[port] = HEADER_WORDS;
              m_pend[port]    = 1'b0;
            end else begin
              m_decided[port]    = 1'b1;
              m_decided_sz[port] = size;
              m_hdr_waits++;
            end
          end else begin
            m_pend[port] = 1'b0;
            m_count[port][C_DISCARD]++;
          end
        end
      end
    end

    // receive word
    sof_now  = w.valid && w.sof;
    frame_on = sof_now || m_in_frame[port];
    write    = 1'b0;
    pos_used = base0 + HEADER_WORDS + m_kw[port];
    if (w.valid) begin
      if (sof_now) begin
        m_cand[port]  = !pend0;
        m_wrote[port] = 1'b0;
        m_kw[port]    = 0;
        m_bytes[port].delete();
        pos_used = base0 + HEADER_WORDS;
        if (pend0) m_busy_drops++;
      end
      if (!frame_on) m_cand[port] = 1'b0;
      has_data = w.nbytes != 0;
      if (frame_on && m_cand[port] && has_data) begin
        if (pos_used < RING_WORDS) begin
          write = 1'b1;
          m_kw[port]++;
          m_wrote[port] = 1'b1;
          for (int b = 0; b < int'(w.nbytes); b++) m_bytes[port].push_back(w.data[8*b+:8]);
          if (pos_used + 1 > m_max_fill[port]) m_max_fill[port] = pos_used + 1;
        end else begin
          m_cand[port] = 1'b0;
        end
      end
    end
    m_data_wr[port] = write;

    // classification result and frame end
    cls_this        = c.valid && !sof_now;
    if (sof_now) m_cls_seen[port] = 1'b0;
    if (e.valid) begin
      if (cls_this) eff = c;
      else if (m_cls_seen[port]) eff = m_cls_latest[port];
      else eff = CLS_MISS_MODEL;
      good    = e.status == '0;
      room_ok = w.valid && frame_on && m_cand[port] && m_wrote[port] && (frames0 < FRAMES_LIMIT);
      hr_ok   = pos_used < model_headroom;
      kept    = good && eff.to_host && room_ok && (eff.express || hr_ok);

      if (good) m_count[port][C_GOOD]++;
      if (e.status.crc_err) m_count[port][C_CRC]++;
      if (e.status.rx_er) m_count[port][C_RXER]++;
      if (e.status.runt) m_count[port][C_RUNT]++;
      if (e.status.oversize) m_count[port][C_OVERSIZE]++;
      if (e.status.overflow) m_count[port][C_OVERFLOW]++;
      if (e.status.abort) m_count[port][C_ABORT]++;
      if (good && eff.to_host && !room_ok) begin
        m_count[port][C_ROOM]++;
        m_drop_flag = 1'b1;
      end
      if (good && eff.to_host && room_ok && !eff.express && !hr_ok) begin
        m_count[port][C_HEADROOM]++;
        m_drop_flag = 1'b1;
      end
      if (good) begin
        m_ts_seen[port] = 1'b1;
        m_ts[port]      = e.ts;
      end

      rec.kept   = kept;
      rec.length = int'(e.length);
      rec.ts     = e.ts;
      rec.cls    = eff;
      rec.bytes  = m_bytes[port];
      m_req_q[port].push_back(rec);
      if (kept) m_pend[port] = 1'b1;

      m_exp_req_v[port]       = 1'b1;
      m_exp_req[port]         = '0;
      m_exp_req[port].valid   = 1'b1;
      m_exp_req[port].src     = e.src;
      m_exp_req[port].length  = e.length;
      m_exp_req[port].good    = good;
      m_exp_req[port].trailer = e.trailer;
      m_exp_req[port].stored  = kept || !eff.to_host;
      m_in_frame[port]        = 1'b0;
    end else if (w.valid) begin
      m_in_frame[port] = frame_on && !w.eof;
    end
    if (cls_this) begin
      m_cls_latest[port] = c;
      m_cls_seen[port]   = 1'b1;
    end
  endfunction

  // one host stream beat against the expected frames
  function automatic void model_beat(output int port, output bit last);
    host_frame        frame;
    logic      [31:0] mask;
    logic      [31:0] expect_word;
    bit               is_last;
    port = 0;
    last = 1'b0;
    if (m_expect_q.size() == 0) begin
      fail($sformatf("stream beat 0x%08h with no frame expected", tdata));
      return;
    end
    frame       = m_expect_q[0];
    port        = frame.port;
    is_last     = m_beat == frame.beats.size() - 1;
    expect_word = frame.beats[m_beat];
    mask        = '0;
    for (int b = 0; b < 4; b++) if (tkeep[b]) mask[8*b+:8] = 8'hFF;
    check(tlast == is_last, $sformatf("port %0d frame beat %0d: tlast %0b", port, m_beat, tlast));
    check(tkeep == ((is_last && m_beat >= HEADER_WORDS) ? frame.last_keep : 4'hF), $sformatf(
          "port %0d beat %0d: tkeep %h", port, m_beat, tkeep));
    check((tdata & mask) == (expect_word & mask), $sformatf(
          "port %0d beat %0d: data %08h expected %08h", port, m_beat, tdata, expect_word));
    m_beat++;
    if (is_last || tlast) begin
      void'(m_expect_q.pop_front());
      m_beat = 0;
      last   = 1'b1;
      m_frames_out++;
    end
  endfunction

  function automatic void model_cycle();
    int base_add  [PORT_N];
    int frames_add[PORT_N];
    int released  [PORT_N];
    int done      [PORT_N];
    int beat_port;
    bit beat_last;

    if (!rst_n) begin
      model_reset();
      return;
    end

    // requests of the previous cycle's frame ends
    for (int port = 0; port < PORT_N; port++) begin
      if (m_exp_req_v[port]) begin
        check(dd_req[port] == m_exp_req[port], $sformatf(
              "port %0d: dd_req %p expected %p", port, dd_req[port], m_exp_req[port]));
      end else begin
        check(!dd_req[port].valid, $sformatf("port %0d: dd_req without a frame end", port));
      end
      m_exp_req_v[port] = 1'b0;
      if (dd_req[port].valid) dd_schedule(port, dd_req[port]);
    end
    if (m_verdict_r[PORT_A].valid && m_verdict_r[PORT_B].valid) m_same_cycle++;

    for (int port = 0; port < PORT_N; port++) begin
      model_port(port, base_add[port], frames_add[port]);
      released[port] = 0;
      done[port]     = 0;
    end

    // host stream
    if (m_stall_r) begin
      check(tvalid && ({tkeep, tlast, tdata} == m_stall_beat), "stream beat changed while stalled");
    end
    m_stall_r    = tvalid && !tready;
    m_stall_beat = {tkeep, tlast, tdata};
    if (tvalid && tready) begin
      model_beat(beat_port, beat_last);
      released[beat_port]++;
      if (beat_last) done[beat_port]++;
    end

    for (int port = 0; port < PORT_N; port++) begin
      m_advance[port]   = m_advance[port] + base_add[port];
      m_base[port]      = m_base[port] + base_add[port] - released[port];
      m_frames[port]    = m_frames[port] + frames_add[port] - done[port];
      m_verdict_r[port] = verdict[port];
      check(m_base[port] >= 0 && m_base[port] <= RING_WORDS, $sformatf(
            "port %0d: model fill %0d out of range", port, m_base[port]));
    end
  endfunction

  // ===========================================================================
  // Engine: model the ended cycle, then drive the next one
  // ===========================================================================

  initial begin
    rx_word = '0;
    rx_end  = '0;
    cls     = '0;
    verdict = '0;
    for (int port = 0; port < PORT_N; port++) begin
      cur_frame[port] = null;
      last_eof[port]  = 0;
    end
    model_reset();
  end

  always @(posedge clk) begin
    model_cycle();
    drive_next(cycle + 1);
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Configuration bus responders, windows 1 to 6
  // ===========================================================================

  logic     [31:0] cfg_mem      [UNIT_N] [64];
  int              cfg_wait     [UNIT_N];
  int              cfg_lat      [UNIT_N];
  bit              cfg_acked_r  [UNIT_N];
  cfg_req_t        cfg_first    [UNIT_N];
  int              cfg_requests;
  bit              cfg_stall;

  function automatic bit cfg_addr_ok(logic [15:0] addr);
    return addr[15:8] == 8'h00;
  endfunction

  always_comb begin
    for (int unit = 1; unit < UNIT_N; unit++) begin
      cfg_rsp[unit] = '0;
      cfg_rsp[unit].ack = cfg_req[unit].valid && !cfg_stall && (cfg_wait[unit] >= cfg_lat[unit]);
      cfg_rsp[unit].err = !cfg_addr_ok(cfg_req[unit].addr);
      cfg_rsp[unit].rdata = (cfg_req[unit].write || !cfg_addr_ok(cfg_req[unit].addr)) ? 32'h0 :
          cfg_mem[unit][cfg_req[unit].addr[7:2]];
    end
  end

  initial begin
    for (int unit = 0; unit < UNIT_N; unit++) begin
      cfg_wait[unit]    = 0;
      cfg_lat[unit]     = 0;
      cfg_acked_r[unit] = 1'b0;
      for (int i = 0; i < 64; i++) cfg_mem[unit][i] = {8'(unit), 8'(i), 16'hC0DE};
    end
    cfg_requests = 0;
    cfg_stall    = 1'b0;
  end

  always @(posedge clk) begin
    int active;
    active = 0;
    for (int unit = 1; unit < UNIT_N; unit++) begin
      if (cfg_req[unit].valid) active++;
      if (!rst_n) begin
        cfg_wait[unit]    = 0;
        cfg_acked_r[unit] = 1'b0;
      end else if (cfg_req[unit].valid) begin
        if (cfg_wait[unit] == 0) begin
          cfg_first[unit] = cfg_req[unit];
          check(!cfg_acked_r[unit], $sformatf("cfg unit %0d: valid right after ack", unit));
          check(cfg_req[unit].addr[1:0] == 2'b00, $sformatf("cfg unit %0d: unaligned", unit));
        end else begin
          check(cfg_req[unit] == cfg_first[unit], $sformatf(
                "cfg unit %0d: request changed before ack", unit));
        end
        if (cfg_rsp[unit].ack) begin
          cfg_requests++;
          if (cfg_req[unit].write && cfg_addr_ok(cfg_req[unit].addr)) begin
            cfg_mem[unit][cfg_req[unit].addr[7:2]] = cfg_req[unit].wdata;
          end
          cfg_wait[unit]    = 0;
          cfg_lat[unit]     = rand_range(0, cfg_lat_max);
          cfg_acked_r[unit] = 1'b1;
        end else begin
          cfg_wait[unit]++;
          cfg_acked_r[unit] = 1'b0;
        end
      end else begin
        cfg_wait[unit]    = 0;
        cfg_acked_r[unit] = 1'b0;
      end
    end
    if (rst_n) check(active <= 1, "more than one cfg request open");
  end

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    rready  = 1'b0;
  end

  // a taken address or data register keeps its ready low until the response
  bit aw_held;
  bit w_held;
  bit ar_held;
  bit ready_armed;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held     = 1'b0;
      w_held      = 1'b0;
      ar_held     = 1'b0;
      ready_armed = 1'b0;
    end else begin
      if (ready_armed) begin
        check(awready == !aw_held, $sformatf(
              "awready %0b with the register %0s", awready, aw_held ? "full" : "empty"));
        check(wready == !w_held, $sformatf(
              "wready %0b with the register %0s", wready, w_held ? "full" : "empty"));
        check(arready == !ar_held, $sformatf(
              "arready %0b with the register %0s", arready, ar_held ? "full" : "empty"));
      end else begin
        check(!awready && !wready && !arready, "ready high in the first cycle after reset");
      end
      if (awvalid && awready) aw_held = 1'b1;
      if (wvalid && wready) w_held = 1'b1;
      if (arvalid && arready) ar_held = 1'b1;
      if (bvalid && bready) begin
        aw_held = 1'b0;
        w_held  = 1'b0;
      end
      if (rvalid && rready) ar_held = 1'b0;
      ready_armed = 1'b1;
    end
  end

  task automatic axi_write(input logic [19:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, output bit ok);
    bit aborted;
    aborted = 1'b0;
    resp    = 2'bxx;
    fork
      begin
        repeat (rand_range(0, axi_delay_max)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!awready && rst_n);
        if (!rst_n) aborted = 1'b1;
        awvalid <= 1'b0;
      end
      begin
        repeat (rand_range(0, axi_delay_max)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready && rst_n);
        if (!rst_n) aborted = 1'b1;
        wvalid <= 1'b0;
      end
    join
    while (!aborted) begin
      bready <= chance(60);
      @(posedge clk);
      if (!rst_n) aborted = 1'b1;
      else if (bvalid && bready) begin
        resp = bresp;
        break;
      end
    end
    bready <= 1'b0;
    ok = !aborted;
  endtask

  task automatic axi_read(input logic [19:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, output bit ok);
    bit aborted;
    aborted = 1'b0;
    data    = 'x;
    resp    = 2'bxx;
    repeat (rand_range(0, axi_delay_max)) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready && rst_n);
    if (!rst_n) aborted = 1'b1;
    arvalid <= 1'b0;
    while (!aborted) begin
      rready <= chance(60);
      @(posedge clk);
      if (!rst_n) aborted = 1'b1;
      else if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        break;
      end
    end
    rready <= 1'b0;
    ok = !aborted;
  endtask

  task automatic wr_check(input logic [19:0] addr, input logic [31:0] data,
                          input logic [1:0] expect_resp, input string what = "");
    logic [1:0] resp;
    bit         ok;
    axi_write(addr, data, 4'hF, resp, ok);
    check(ok && (resp == expect_resp), $sformatf(
          "write %05h %s: resp %0d expected %0d", addr, what, resp, expect_resp));
  endtask

  task automatic rd_check(input logic [19:0] addr, input logic [31:0] expect_data,
                          input logic [1:0] expect_resp, input string what = "");
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          ok;
    axi_read(addr, data, resp, ok);
    check(ok && (resp == expect_resp) && (data == expect_data), $sformatf(
          "read %05h %s: %08h resp %0d expected %08h resp %0d",
          addr,
          what,
          data,
          resp,
          expect_data,
          expect_resp
          ));
  endtask

  task automatic rd_value(input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    bit         ok;
    axi_read(addr, data, resp, ok);
    check(ok && (resp == AXI_RESP_OKAY), $sformatf("read %05h: resp %0d", addr, resp));
  endtask

  // ===========================================================================
  // Host stream sink
  // ===========================================================================

  always @(posedge clk) begin
    tready <= chance(tready_pct);
  end

  // ===========================================================================
  // Traffic generation
  // ===========================================================================

  int          len_min;
  int          len_max;
  int          long_pct;
  int          err_pct;
  int          nohost_pct;
  int          express_pct;
  int          prp_pct;
  int          dup_pct;
  int          word_gap;
  int          frame_gap_min;
  int          frame_gap_max;
  logic [15:0] prp_seq;

  function automatic rx_frame new_frame(int port, int length, logic [47:0] src, bit with_rct,
                                        logic [15:0] seq);
    rx_frame frame;
    frame = new(frame_serial, port);
    frame_serial++;
    frame.build(length, src, with_rct, seq, (port == PORT_A) ? LAN_ID_A : LAN_ID_B);
    frame.word_gap_max  = word_gap;
    frame.gap_before    = rand_range(frame_gap_min, frame_gap_max);
    frame.cls.hit       = chance(70);
    frame.cls.entry     = frame.cls.hit ? 6'($urandom) : 6'h0;
    frame.cls.to_host   = !chance(nohost_pct);
    frame.cls.express   = chance(express_pct);
    frame.cls.tclass    = 3'($urandom);
    frame.cls.sub_valid = chance(30);
    frame.cls.sub       = 7'($urandom);
    if (length < FRAME_MIN) frame.status.runt = 1'b1;
    return frame;
  endfunction

  function automatic void add_errors(rx_frame frame);
    case (rand_range(
        0, 5
    ))
      0: frame.status.crc_err = 1'b1;
      1: frame.status.rx_er = 1'b1;
      2: frame.status.overflow = 1'b1;
      3: begin
        frame.status.abort = 1'b1;
        frame.empty_end    = 1'b1;
      end
      4: frame.status.crc_err = 1'b1;
      default: begin
        frame.status.crc_err = 1'b1;
        frame.status.rx_er   = 1'b1;
      end
    endcase
  endfunction

  // one frame, or a PRP pair on both ports with its own timing on each
  function automatic void gen_traffic();
    int             length;
    logic    [47:0] src;
    bit             pair;
    rx_frame        frame;
    rx_frame        twin;
    int             port;
    if (chance(long_pct)) length = rand_range(1000, FRAME_MAX);
    else length = rand_range(len_min, len_max);
    if (chance(3)) length = rand_range(20, FRAME_MIN - 1);
    if (chance(2)) length = rand_range(1, 12);
    src  = {16'h0200, 16'($urandom_range(15)), 16'h0001};
    pair = chance(prp_pct);
    port = rand_range(0, 1);
    if (pair) begin
      prp_seq++;
      frame = new_frame(PORT_A, length, src, 1'b1, prp_seq);
      if (chance(err_pct)) add_errors(frame);
      frame_q[PORT_A].push_back(frame);
      if (chance(dup_pct)) begin
        twin     = new_frame(PORT_B, length, src, 1'b1, prp_seq);
        twin.cls = frame.cls;
        if (chance(err_pct)) add_errors(twin);
        frame_q[PORT_B].push_back(twin);
      end
    end else begin
      frame = new_frame(port, length, src, 1'b0, 16'h0);
      if (chance(err_pct)) add_errors(frame);
      if (chance(1)) begin
        frame.build(FRAME_MAX + 1, src, 1'b0, 16'h0, 4'h0);
        frame.status.oversize = 1'b1;
      end
      frame_q[port].push_back(frame);
    end
  endfunction

  task automatic run_traffic(int frames, int queue_low);
    int made;
    made = 0;
    while (made < frames) begin
      while ((frame_q[PORT_A].size() < queue_low) && (frame_q[PORT_B].size() < queue_low) &&
             (made < frames)) begin
        gen_traffic();
        made++;
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_idle(int max_cycles);
    longint start;
    start = cycle;
    while ((frame_q[PORT_A].size() != 0) || (frame_q[PORT_B].size() != 0) ||
           (cur_frame[PORT_A] != null) || (cur_frame[PORT_B] != null) ||
           (verdict_sched[PORT_A].num() != 0) || (verdict_sched[PORT_B].num() != 0) ||
           (cls_sched[PORT_A].num() != 0) || (cls_sched[PORT_B].num() != 0) ||
           (m_req_q[PORT_A].size() != 0) || (m_req_q[PORT_B].size() != 0) ||
           (m_expect_q.size() != 0) || tvalid) begin
      @(posedge clk);
      if (cycle - start > max_cycles) begin
        fail($sformatf("traffic did not drain: %0d frames expected", m_expect_q.size()));
        break;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  function automatic void set_defaults();
    tready_pct     = 80;
    dd_lat_min     = 1;
    dd_lat_max     = DD_LAT_MAX;
    sync_pct       = 30;
    dd_reject_pct  = 5;
    cfg_lat_max    = 4;
    axi_delay_max  = 3;
    model_headroom = HEADROOM_DEF;
    stream_hold    = 1'b0;
    len_min        = FRAME_MIN;
    len_max        = 300;
    long_pct       = 5;
    err_pct        = 8;
    nohost_pct     = 10;
    express_pct    = 30;
    prp_pct        = 70;
    dup_pct        = 85;
    word_gap       = 3;
    frame_gap_min  = 30;
    frame_gap_max  = 120;
    prp_seq        = 16'h1000;
    frame_serial   = 0;
    irq_in         = '0;
  endfunction

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // End-of-test register checks against the model
  // ===========================================================================

  task automatic check_counters();
    logic [31:0] value;
    for (int port = 0; port < PORT_N; port++) begin
      for (int idx = 0; idx < N_COUNTERS; idx++) begin
        rd_value(((port == PORT_A) ? A_COUNT_A : A_COUNT_B) + 20'(4 * idx), value);
        check(value == 32'(m_count[port][idx]), $sformatf(
              "port %0d counter %0d: %0d expected %0d", port, idx, value, m_count[port][idx]));
      end
    end
  endtask

  task automatic check_quiet_status();
    logic [31:0] value;
    rd_value(A_RING_STATUS_A, value);
    check(value == 32'h0, $sformatf("ring A status %08h after drain", value));
    rd_value(A_RING_STATUS_B, value);
    check(value == 32'h0, $sformatf("ring B status %08h after drain", value));
    rd_value(A_IRQ_STATUS, value);
    check(value[1] == m_drop_flag, $sformatf(
          "IRQ_STATUS.RX_DROP %0b expected %0b", value[1], m_drop_flag));
    check(value[0] == 1'b0, "IRQ_STATUS.RX_AVAIL set after drain");
    for (int port = 0; port < PORT_N; port++) begin
      logic [19:0] base;
      base = (port == PORT_A) ? A_TS_A_NS : A_TS_B_NS;
      rd_value(base, value);
      check(value == (m_ts_seen[port] ? {1'b1, 1'b0, m_ts[port].ns} : 32'h0), $sformatf(
            "port %0d TS_NS %08h", port, value));
      rd_value(base + 20'h4, value);
      check(value == (m_ts_seen[port] ? m_ts[port].sec[31:0] : 32'h0), $sformatf(
            "port %0d TS_SEC_LO %08h", port, value));
      rd_value(base + 20'h8, value);
      check(value == (m_ts_seen[port] ? 32'(m_ts[port].sec[47:32]) : 32'h0), $sformatf(
            "port %0d TS_SEC_HI %08h", port, value));
    end
  endtask

  function automatic void report_traffic();
    $display(
        "traffic: %0d frames delivered, %0d busy drops, %0d header waits, %0d same-cycle verdicts",
        m_frames_out, m_busy_drops, m_hdr_waits, m_same_cycle);
    for (int port = 0; port < PORT_N; port++) begin
      $display("port %0d: %0d words committed (ring wraps %0d), max fill %0d, counters %p", port,
               m_advance[port], m_advance[port] / RING_WORDS, m_max_fill[port], m_count[port]);
    end
  endfunction

  `include "tb_regs_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    rst_n  = 1'b0;
    tready = 1'b0;
    checks = 0;
    errors = 0;
    set_defaults();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "axil";
    repeat (4) @(posedge clk);
    case (test_name)
      "axil":        test_axil();
      "rx_random":   test_rx_random();
      "rx_headroom": test_rx_headroom();
      "rx_sync":     test_rx_sync();
      "rx_reset":    test_rx_reset();
      "rx_wrap":     test_rx_wrap();
      "rx_regs":     test_rx_regs();
      "count_clear": test_count_clear();
      default:       fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk);
    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
