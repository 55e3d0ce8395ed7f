// =============================================================================
// tb_gsub.sv : unit testbench of subscription supervision
// =============================================================================

`timescale 1ns / 1ps

module tb_gsub;

  import tbr_pkg::*;
  import tbr_gsub_pkg::*;

  `include "dv/tests/cases/gsub_cases.svh"

  localparam real CLK_NS = 1.739;
  localparam longint WATCHDOG = 4_000_000;
  localparam int GAP_MIN = 92;  // interframe gap and preamble, 20 byte times

  // ===========================================================================
  // Case tables
  // ===========================================================================

  logic [  7:0] frame_bytes[  GSUB_BYTE_N];
  logic [255:0] frame_rec  [ GSUB_FRAME_N];
  logic [543:0] config_rec [GSUB_CONFIG_N];

  function automatic int rec_len(int f);
    return int'(frame_rec[f][239:224]);
  endfunction

  function automatic int rec_cfg(int f);
    return int'(frame_rec[f][223:216]);
  endfunction

  function automatic int rec_outcome(int f);
    return int'(frame_rec[f][215:208]);
  endfunction

  function automatic logic rec_sub_valid(int f);
    return frame_rec[f][200];
  endfunction

  function automatic logic [31:0] rec_st(int f);
    return frame_rec[f][191:160];
  endfunction

  function automatic logic [31:0] rec_sq(int f);
    return frame_rec[f][159:128];
  endfunction

  function automatic logic [31:0] rec_tal(int f);
    return frame_rec[f][127:96];
  endfunction

  function automatic logic [31:0] rec_data(int f);
    return frame_rec[f][95:64];
  endfunction

  function automatic int rec_offset(int f);
    return int'(frame_rec[f][63:32]);
  endfunction

  // record word w: 0 scalars, 1 to 16 the STG_MEMBER words
  function automatic logic [31:0] cfg_word(int c, int w);
    return config_rec[c][543-32*w-:32];
  endfunction

  function automatic logic cfg_enable(int c);
    return cfg_word(c, 0) [24];
  endfunction

  function automatic int frame_words(int f);
    return (rec_len(f) + 3) / 4;
  endfunction

  function automatic int header_word(int f);
    int off;
    off = rec_offset(f);
    if (frame_bytes[off+12] == 8'h81 && frame_bytes[off+13] == 8'h00) return 5;
    return 4;
  endfunction

  function automatic rx_word_t word_of(int f, int w);
    rx_word_t word_v;
    int       nb;
    int       len;
    int       off;
    len           = rec_len(f);
    off           = rec_offset(f);
    nb            = (len - 4 * w >= 4) ? 4 : len - 4 * w;
    word_v        = '0;
    word_v.valid  = 1'b1;
    word_v.sof    = (w == 0);
    word_v.eof    = (4 * w + nb == len);
    word_v.nbytes = 3'(nb);
    for (int b = 0; b < 4; b++) word_v.data[8*b+:8] = (b < nb) ? frame_bytes[off+4*w+b] : 8'h00;
    return word_v;
  endfunction

  // ===========================================================================
  // Clock, time, DUT
  // ===========================================================================

  logic                                    i_clk = 1'b0;
  logic                                    i_rst_n = 1'b0;
  cfg_req_t                                cfg_req;
  cfg_rsp_t                                cfg_rsp;
  rx_word_t    [PORT_N-1:0]                rx_word;
  rx_end_t     [PORT_N-1:0]                rx_end;
  cls_result_t [PORT_N-1:0]                cls;
  dd_verdict_t [PORT_N-1:0]                verdict;
  ptp_time_t                               ptp_time;
  mono_time_t                              mono_time;
  logic                                    tick_us;
  logic        [ SUB_N-1:0][ MEMBER_N-1:0] sub_data;
  logic        [ SUB_N-1:0][QUALITY_W-1:0] sub_quality;
  logic                                    irq;

  longint                                  cycle = 0;

  always #(CLK_NS / 2.0) i_clk = ~i_clk;

  // PTP nanoseconds count core cycles, so expected stamps are cycle numbers
  always @(posedge i_clk) begin
    cycle         <= cycle + 1;
    ptp_time.sec  <= '0;
    ptp_time.ns   <= NS_W'(cycle + 1);
    ptp_time.frac <= '0;
    mono_time     <= '0;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  tbr_gsub u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg_req),
      .o_cfg        (cfg_rsp),
      .i_rx_word    (rx_word),
      .i_rx_end     (rx_end),
      .i_cls        (cls),
      .i_verdict    (verdict),
      .i_ptp_time   (ptp_time),
      .i_mono_time  (mono_time),
      .i_tick_us    (tick_us),
      .o_sub_data   (sub_data),
      .o_sub_quality(sub_quality),
      .o_irq        (irq)
  );

  int checks = 0;
  int errors = 0;

  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  // ===========================================================================
  // Reference model of the supervision state
  // ===========================================================================

  typedef struct {
    logic [31:0] sec;
    logic [31:0] ns_lo;
    logic [31:0] ns_hi;
    logic [6:0]  sub;
    logic [1:0]  cause;
    logic [2:0]  quality;
    logic [31:0] data;
  } ev_t;

  bit            m_enable    [SUB_N];
  int            m_cfg       [SUB_N];
  bit            m_known     [SUB_N];
  logic   [31:0] m_st        [SUB_N];
  logic   [31:0] m_sq        [SUB_N];
  logic   [31:0] m_data      [SUB_N];
  logic   [ 2:0] m_quality   [SUB_N];
  bit            m_sched     [SUB_N];
  logic   [31:0] m_deadline  [SUB_N];
  bit            m_uncertain [SUB_N];
  longint        m_early     [SUB_N];
  bit            m_ever      [SUB_N];
  longint        m_settle    [SUB_N];
  longint        m_count     [CNT_N];
  longint        m_now;
  int            m_ever_n;
  ev_t           m_events    [SUB_N] [$];
  int            m_ev_queued;
  bit            m_overflow;

  function automatic void model_reset();
    for (int s = 0; s < SUB_N; s++) begin
      m_enable[s]    = 1'b0;
      m_cfg[s]       = -1;
      m_known[s]     = 1'b0;
      m_st[s]        = '0;
      m_sq[s]        = '0;
      m_data[s]      = '0;
      m_quality[s]   = '0;
      m_sched[s]     = 1'b0;
      m_deadline[s]  = '0;
      m_uncertain[s] = 1'b0;
      m_early[s]     = -1;
      m_ever[s]      = 1'b0;
      m_settle[s]    = 0;
      m_events[s].delete();
    end
    for (int k = 0; k < CNT_N; k++) m_count[k] = 0;
    m_now       = 0;
    m_ever_n    = 0;
    m_ev_queued = 0;
    m_overflow  = 1'b0;
  endfunction

  function automatic void model_push(int s, int cause, longint lo, longint hi, logic [31:0] sec);
    ev_t ev;
    if (m_ev_queued >= int'(EVQ_N)) begin
      m_overflow = 1'b1;
      return;
    end
    ev.sec     = sec;
    ev.ns_lo   = 32'(lo);
    ev.ns_hi   = 32'(hi);
    ev.sub     = 7'(s);
    ev.cause   = 2'(cause);
    ev.quality = m_quality[s];
    ev.data    = m_data[s];
    m_events[s].push_back(ev);
    m_ev_queued++;
  endfunction

  function automatic bit next_of(logic [31:0] prev, logic [31:0] value);
    return (value == prev + 32'd1) || (prev == '1 && value == 32'd1);
  endfunction

  // a tick between the verdict and the commit's second stage moves the
  // deadline by one microsecond
  bit     tick_on = 1'b0;
  int     tick_period = 575;
  longint tick_next = 0;

  function automatic bit tick_within(longint from, longint to);
    if (!tick_on) return 1'b0;
    for (longint c = tick_next - tick_period; c <= to; c += tick_period) begin
      if (c >= from) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_frame(int s, int f, logic [31:0] ts_sec, longint ts_ns, longint at);
    int          outcome;
    logic [31:0] st;
    logic [31:0] sq;
    logic [31:0] tal;
    bit          oos;
    logic [ 2:0] quality;
    outcome = rec_outcome(f);
    if (rec_cfg(f) != m_cfg[s]) begin
      fail($sformatf(
           "testbench: frame %0d for config %0d sent to subscription %0d of config %0d",
           f,
           rec_cfg(
               f
           ),
           s,
           m_cfg[s]
           ));
      return;
    end
    if (outcome == 1) begin
      m_count[CNT_MALFORMED]++;
      return;
    end
    if (outcome == 2) begin
      m_count[CNT_CUTOFF]++;
      return;
    end
    st = rec_st(f);
    sq = rec_sq(f);
    if (m_known[s] && st == m_st[s] && sq == m_sq[s]) return;
    oos = m_known[s] &&
        !((st == m_st[s] && next_of(m_sq[s], sq)) || (next_of(m_st[s], st) && sq == 0));
    if (oos) m_count[CNT_OOS]++;
    quality = {oos, 1'b0, 1'b1};
    tal     = rec_tal(f);
    if (tal > 32'd2097151) tal = 32'd2097151;
    if (tal == 0) tal = 32'd1;
    m_known[s]     = 1'b1;
    m_st[s]        = st;
    m_sq[s]        = sq;
    m_sched[s]     = 1'b1;
    m_deadline[s]  = 32'(m_now) + tal * 32'd1000;
    m_uncertain[s] = tick_within(at - 2, at + 40);
    m_early[s]     = -1;
    m_settle[s]    = at + 60;
    if (!m_ever[s]) begin
      m_ever[s] = 1'b1;
      m_ever_n++;
    end
    if (quality != m_quality[s] || rec_data(f) != m_data[s]) begin
      m_quality[s] = quality;
      m_data[s]    = rec_data(f);
      model_push(s, 0, ts_ns, ts_ns, ts_sec);
    end
  endfunction

  function automatic void model_config(int s, int c, longint lo, longint hi);
    m_enable[s] = cfg_enable(c);
    m_cfg[s]    = c;
    m_known[s]  = 1'b0;
    m_sched[s]  = 1'b0;
    m_settle[s] = hi;
    if (m_quality[s] != 0 || m_data[s] != 0) begin
      m_quality[s] = '0;
      m_data[s]    = '0;
      model_push(s, 2, lo, hi, '0);
    end
  endfunction

  // the subscription whose expiry may be voided by its own frame
  int race_sub = -1;
  int race_cancels = 0;

  always @(posedge i_clk) begin
    if (u_dut.u_pipe.o_check_ret && u_dut.u_pipe.cancel) race_cancels++;
  end

  function automatic void model_tick(longint at);
    longint bound;
    m_now++;
    bound = 8 + m_ever_n + 24;
    for (int s = 0; s < SUB_N; s++) begin
      if (m_sched[s] && m_deadline[s] == 32'(m_now)) begin
        if (s == race_sub) begin
          m_settle[s] = at + tick_period;
        end else if (m_uncertain[s]) begin
          m_settle[s]    = at + tick_period + bound;
          m_deadline[s]  = m_deadline[s] + 1;
          m_uncertain[s] = 1'b0;
          m_early[s]     = at;
        end else begin
          m_sched[s]   = 1'b0;
          m_quality[s] = {m_quality[s][2], 1'b1, 1'b0};
          m_count[CNT_EXPIRED]++;
          model_push(s, 1, (m_early[s] >= 0) ? m_early[s] : at, at + bound, '0);
          if (m_settle[s] < at + bound) m_settle[s] = at + bound;
        end
      end
    end
  endfunction

  // outputs of every settled subscription against the model
  function automatic void compare_outputs(longint at);
    for (int s = 0; s < SUB_N; s++) begin
      if (m_settle[s] > at) continue;
      checks++;
      if (sub_quality[s] !== m_quality[s] || sub_data[s] !== m_data[s]) begin
        fail($sformatf(
             "cycle %0d sub %0d: quality %b data %h, expected %b %h",
             at,
             s,
             sub_quality[s],
             sub_data[s],
             m_quality[s],
             m_data[s]
             ));
        m_quality[s] = sub_quality[s];
        m_data[s]    = sub_data[s];
      end
    end
  endfunction

  // ===========================================================================
  // Microsecond ticks
  // ===========================================================================

  longint last_tick = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n || !tick_on) begin
      tick_us   <= 1'b0;
      tick_next <= cycle + 1 + tick_period;
    end else if (cycle == tick_next) begin
      compare_outputs(cycle);
      tick_us   <= 1'b1;
      tick_next <= tick_next + tick_period;
      last_tick <= cycle + 1;
      model_tick(cycle);
    end else begin
      tick_us <= 1'b0;
    end
  end

  // ===========================================================================
  // Port drivers: words at 18 or 19 cycles, classification 1 to CLS_LAT_MAX
  // cycles after the header word, verdict 1 to DD_LAT_MAX after the request
  // ===========================================================================

  typedef struct {
    int     f;
    int     sub;
    int     dup;      // frames with one dup id share one acceptance
    bit     accept;
    bit     abort;    // a commit of the subscription aborts this frame
    int     dd_lat;
    int     cls_lat;
    int     spacing;  // 0: the port's average word rate
    longint start;    // earliest first word
    int     delay;    // extra gap before the frame
    int     gap;      // cycles from the end word to the next frame
    int     tail;     // last words sent back to back, whatever the spacing
    int     id;
  } job_t;

  job_t   job_q                                                                        [PORT_N] [$];
  bit     drv_busy                                                                     [PORT_N];
  job_t   drv_job                                                                      [PORT_N];
  int     drv_word                                                                     [PORT_N];
  longint drv_next                                                                     [PORT_N];
  longint drv_ready                                                                    [PORT_N];
  longint drv_cls_at                                                                   [PORT_N];
  job_t   vq_job                                                                       [PORT_N] [$];
  longint vq_at                                                                        [PORT_N] [$];
  longint vq_eof                                                                       [PORT_N] [$];
  bit     dup_seen                                                                     [int];
  longint eof_cycle                                                                    [PORT_N];
  int     words_out                                                                    [PORT_N];
  int     jobs_done                                                                    [PORT_N];
  int     inflight                                                                     [ SUB_N];
  int     job_id = 0;
  longint drv_early = -1;  // the reset-release edge, to drive the first cycle after it

  function automatic void drivers_reset();
    for (int p = 0; p < PORT_N; p++) begin
      job_q[p].delete();
      vq_job[p].delete();
      vq_at[p].delete();
      vq_eof[p].delete();
      drv_busy[p]   = 1'b0;
      drv_cls_at[p] = -1;
      drv_ready[p]  = 0;
      words_out[p]  = 0;
    end
    for (int s = 0; s < SUB_N; s++) inflight[s] = 0;
    dup_seen.delete();
  endfunction

  always @(posedge i_clk) begin
    for (int p = 0; p < PORT_N; p++) begin
      rx_word_t    word_v;
      rx_end_t     end_v;
      cls_result_t cls_v;
      dd_verdict_t verdict_v;
      word_v    = '0;
      end_v     = '0;
      cls_v     = '0;
      verdict_v = '0;

      if (i_rst_n || cycle == drv_early) begin
        if (!drv_busy[p] && job_q[p].size() != 0 && cycle >= drv_ready[p] + job_q[p][0].delay
            && cycle >= job_q[p][0].start) begin
          drv_job[p]  = job_q[p].pop_front();
          drv_busy[p] = 1'b1;
          drv_word[p] = 0;
          drv_next[p] = cycle;
        end

        if (drv_busy[p] && cycle == drv_next[p]) begin
          word_v = word_of(drv_job[p].f, drv_word[p]);
          words_out[p]++;
          if (drv_word[p] == header_word(
                  drv_job[p].f
              ) || (word_v.eof && drv_word[p] < header_word(
                  drv_job[p].f
              ))) begin
            drv_cls_at[p] = cycle + 1 + drv_job[p].cls_lat;
          end
          if (word_v.eof) begin
            end_v.valid  = 1'b1;
            end_v.length = LEN_W'(rec_len(drv_job[p].f));
            end_v.ts.sec = 48'(drv_job[p].id);
            end_v.ts.ns  = NS_W'(cycle);
            eof_cycle[p] = cycle;
            drv_busy[p]  = 1'b0;
            drv_ready[p] = cycle + drv_job[p].gap;
            vq_job[p].push_back(drv_job[p]);
            vq_at[p].push_back(cycle + 1 + drv_job[p].dd_lat);
            vq_eof[p].push_back(cycle);
          end else begin
            drv_word[p]++;
            if (drv_word[p] >= frame_words(drv_job[p].f) - drv_job[p].tail) begin
              drv_next[p] = cycle + 1;
            end else begin
              drv_next[p] = cycle +
                  ((drv_job[p].spacing == 0) ? 18 + $urandom_range(1) : drv_job[p].spacing);
            end
          end
        end

        if (cycle == drv_cls_at[p]) begin
          cls_v.valid     = 1'b1;
          cls_v.sub_valid = rec_sub_valid(drv_job[p].f);
          cls_v.sub       = SUB_W'(drv_job[p].sub);
          drv_cls_at[p]   = -1;
        end

        if (vq_at[p].size() != 0 && cycle == vq_at[p][0]) begin
          job_t   vjob;
          longint veof;
          bit     accept;
          vjob = vq_job[p].pop_front();
          veof = vq_eof[p].pop_front();
          void'(vq_at[p].pop_front());
          accept = vjob.accept;
          if (vjob.dup >= 0) begin
            accept             = !dup_seen.exists(vjob.dup);
            dup_seen[vjob.dup] = 1'b1;
          end
          verdict_v.valid       = 1'b1;
          verdict_v.sub_accept  = accept;
          verdict_v.host_accept = accept;
          if (accept && !vjob.abort && rec_sub_valid(vjob.f) && m_enable[vjob.sub]) begin
            model_frame(vjob.sub, vjob.f, 32'(vjob.id), veof, cycle);
          end
          inflight[vjob.sub]--;
          jobs_done[p]++;
        end
      end

      rx_word[p] <= word_v;
      rx_end[p]  <= end_v;
      cls[p]     <= cls_v;
      verdict[p] <= verdict_v;
    end
  end

  // queue a frame; dd_lat and cls_lat below 0 draw them at random
  function automatic void send(
      int p, int f, int s, bit accept = 1'b1, int dup = -1, int dd_lat = -1, int cls_lat = -1,
      int spacing = 0, longint start = 0, bit abort = 1'b0, int delay = 0, int gap = GAP_MIN,
      int tail = 0);
    job_t job;
    job.f       = f;
    job.sub     = s;
    job.dup     = dup;
    job.accept  = accept;
    job.abort   = abort;
    job.dd_lat  = (dd_lat < 0) ? 1 + $urandom_range(DD_LAT_MAX - 1) : dd_lat;
    job.cls_lat = (cls_lat < 0) ? $urandom_range(CLS_LAT_MAX - 1) : cls_lat;
    job.spacing = spacing;
    job.start   = start;
    job.delay   = delay;
    job.gap     = gap;
    job.tail    = tail;
    job.id      = ++job_id;
    inflight[s]++;
    job_q[p].push_back(job);
  endfunction

  task automatic wait_ports_idle();
    while (job_q[0].size() != 0 || job_q[1].size() != 0 || drv_busy[0] || drv_busy[1]
           || vq_at[0].size() != 0 || vq_at[1].size() != 0) begin
      @(posedge i_clk);
    end
    repeat (60) @(posedge i_clk);
  endtask

  task automatic wait_queue_below(int p, int n);
    while (job_q[p].size() >= n) @(posedge i_clk);
  endtask

  // ===========================================================================
  // Input buffer occupancy: frame starts lost to a full buffer
  // ===========================================================================

  // Words are taken as the port delivers them and removed as the walker pops
  // them. A start word that finds INBUF_N - 1 words is lost, and so is every
  // further word of its frame but the end word.
  int m_inbuf_used [PORT_N];
  bit m_inbuf_frame[PORT_N];
  bit m_inbuf_over [PORT_N];

  for (genvar gp = 0; gp < PORT_N; gp++) begin : g_inbuf_model
    always @(posedge i_clk) begin
      rx_word_t word_v;
      bit       accept;
      bit       room;
      bit       write;
      if (!i_rst_n) begin
        m_inbuf_used[gp]  = 0;
        m_inbuf_frame[gp] = 1'b0;
        m_inbuf_over[gp]  = 1'b0;
      end else begin
        word_v = rx_word[gp];
        accept = word_v.valid && (word_v.sof || m_inbuf_frame[gp]);
        room   = (m_inbuf_used[gp] < int'(INBUF_N) - (word_v.eof ? 0 : 1));
        write  = accept && room && (word_v.sof || word_v.eof || !m_inbuf_over[gp]);
        if (accept && word_v.sof && !room) m_count[CNT_START_LOST]++;
        if (accept) begin
          m_inbuf_frame[gp] = !word_v.eof;
          m_inbuf_over[gp]  = !room || (!word_v.sof && m_inbuf_over[gp]);
        end
        m_inbuf_used[gp] += int'(write) - int'(u_dut.g_port[gp].u_walker.pop);
      end
    end
  end

  // ===========================================================================
  // Configuration bus
  // ===========================================================================

  task automatic cfg_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int guard;
    cfg_req.valid <= 1'b1;
    cfg_req.write <= write;
    cfg_req.addr  <= addr;
    cfg_req.wdata <= wdata;
    guard = 0;
    do begin
      @(posedge i_clk);
      guard++;
      if (guard > 2000) $fatal(1, "cfg access to %h not answered", addr);
    end while (!cfg_rsp.ack);
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    cfg_req.valid <= 1'b0;
    @(posedge i_clk);
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] wdata, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    cfg_access(1'b1, addr, wdata, rdata, err);
    checks++;
    if (err !== expect_err)
      fail($sformatf("write %h: err %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] rdata, input bit expect_err = 1'b0);
    bit err;
    cfg_access(1'b0, addr, '0, rdata, err);
    checks++;
    if (err !== expect_err)
      fail($sformatf("read %h: err %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic rd_check(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    rd(addr, rdata);
    if (rdata !== expected) fail($sformatf("%s: read %h, expected %h", what, rdata, expected));
  endtask

  // write configuration c of the table into the staging registers
  task automatic stage(int c);
    wr(REG_STG_CONFIG, {18'b0, cfg_word(c, 0) [21:16], 7'b0, cfg_word(c, 0) [24]});
    wr(REG_STG_TAGS, {16'b0, cfg_word(c, 0) [15:0]});
    for (int k = 0; k < 16; k++) wr(REG_STG_MEMBER + 16'(4 * k), cfg_word(c, 1 + k));
  endtask

  task automatic configure(int s, int c);
    stage(c);
    commit(s, c);
  endtask

  // commit the staging registers already holding configuration c
  task automatic commit(int s, int c);
    longint lo;
    lo          = cycle;
    m_settle[s] = cycle + 10_000;
    wr(REG_SUB_COMMAND, 32'(s));
    model_config(s, c, lo, cycle);
  endtask

  // ===========================================================================
  // Event queue, counters and status against the model
  // ===========================================================================

  task automatic drain_events();
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] w2;
    logic [31:0] w3;
    int          s;
    ev_t         ev;
    forever begin
      rd(REG_EVQ_ENTRY0, w0);
      if (!w0[31]) break;
      rd(REG_EVQ_ENTRY1, w1);
      rd(REG_EVQ_ENTRY2, w2);
      rd(REG_EVQ_ENTRY3, w3);
      s = int'(w0[6:0]);
      m_ev_queued--;
      checks++;
      // an expiry that its own frame just missed in a race
      if (s == race_sub && w0[17:16] == 2'd1
          && (m_events[s].size() == 0 || m_events[s][0].cause != 2'd1)) begin
        m_count[CNT_EXPIRED]++;
        m_ev_queued++;
        continue;
      end
      if (m_events[s].size() == 0) begin
        fail($sformatf("event of subscription %0d not expected (cause %0d)", s, w0[17:16]));
        continue;
      end
      ev = m_events[s].pop_front();
      if (w0[17:16] !== ev.cause || w0[26:24] !== ev.quality || w1 !== ev.data
          || w3 !== ev.sec || w2 < ev.ns_lo || w2 > ev.ns_hi) begin
        fail($sformatf(
             "event of %0d: cause %0d quality %b data %h stamp %0d.%0d, expected %0d %b %h %0d.[%0d,%0d]",
             s,
             w0[17:16],
             w0[26:24],
             w1,
             w3,
             w2,
             ev.cause,
             ev.quality,
             ev.data,
             ev.sec,
             ev.ns_lo,
             ev.ns_hi
             ));
      end
    end
  endtask

  task automatic check_events_empty();
    logic [31:0] status;
    drain_events();
    for (int s = 0; s < SUB_N; s++) begin
      checks++;
      if (m_events[s].size() != 0) begin
        fail($sformatf("%0d events of subscription %0d missing", m_events[s].size(), s));
        m_events[s].delete();
      end
    end
    m_ev_queued = 0;
    rd(REG_EVQ_STATUS, status);
    if (status[8] !== m_overflow)
      fail($sformatf("overflow flag %0b, expected %0b", status[8], m_overflow));
  endtask

  task automatic check_counters();
    logic [31:0] value;
    for (int k = 0; k < CNT_N; k++) begin
      rd(REG_CNT_BASE + 16'(4 * k), value);
      if (value !== 32'(m_count[k]))
        fail($sformatf("counter %0d: %0d, expected %0d", k, value, m_count[k]));
    end
  endtask

  task automatic check_status(int s);
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] w2;
    logic [31:0] w3;
    logic [15:0] base;
    base = REG_SUB_STATUS + 16'(16 * s);
    rd(base, w0);
    rd(base + 16'd4, w1);
    rd(base + 16'd8, w2);
    rd(base + 16'd12, w3);
    checks++;
    if (w0[2:0] !== m_quality[s] || w0[4] !== m_known[s] || w0[5] !== m_sched[s]
        || w0[8] !== m_enable[s] || w1 !== m_data[s]) begin
      fail($sformatf(
           "status of %0d: %h %h, expected quality %b known %0b sched %0b enable %0b data %h",
           s,
           w0,
           w1,
           m_quality[s],
           m_known[s],
           m_sched[s],
           m_enable[s],
           m_data[s]
           ));
    end
    if (m_known[s] && (w2 !== m_st[s] || w3 !== m_sq[s])) begin
      fail($sformatf("status of %0d: stNum %h sqNum %h, expected %h %h", s, w2, w3, m_st[s], m_sq[s]
           ));
    end
  endtask

  task automatic final_checks();
    wait_ports_idle();
    compare_outputs(cycle);
    for (int s = 0; s < SUB_N; s++) begin
      if (m_cfg[s] >= 0) check_status(s);
    end
    check_events_empty();
    check_counters();
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic core_reset(int n);
    i_rst_n       <= 1'b0;
    cfg_req.valid <= 1'b0;
    repeat (n) @(posedge i_clk);
    drivers_reset();
    model_reset();
    i_rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  `include "dv/units/gsub/tb_gsub_scenarios.svh"

  initial begin
    string test;
    $readmemh("dv/tests/cases/gsub_bytes.hex", frame_bytes);
    $readmemh("dv/tests/cases/gsub_frames.hex", frame_rec);
    $readmemh("dv/tests/cases/gsub_configs.hex", config_rec);
    cfg_req   = '0;
    rx_word   = '0;
    rx_end    = '0;
    cls       = '0;
    verdict   = '0;
    ptp_time  = '0;
    mono_time = '0;
    tick_us   = 1'b0;
    for (int p = 0; p < PORT_N; p++) jobs_done[p] = 0;
    drivers_reset();
    model_reset();
    if (!$value$plusargs("TEST=%s", test)) test = "walk";
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);

    case (test)
      "walk":     test_walk();
      "seq":      test_seq();
      "tal":      test_tal();
      "dual":     test_dual();
      "reconfig": test_reconfig();
      "evq":      test_evq();
      "reset":    test_reset();
      "latency":  test_latency();
      "random":   test_random();
      "race":     test_race();
      "snapshot": test_snapshot();
      "burst":    test_burst();
      "lag":      test_lag();
      "header":   test_header();
      default:    fail({"unknown test ", test});
    endcase

    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
