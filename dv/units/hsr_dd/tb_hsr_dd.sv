// =============================================================================
// tb_hsr_dd.sv : unit testbench of tbr_hsr_dd
// =============================================================================

module tb_hsr_dd;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tb_hsr_dd_pkg::*;

  localparam longint WATCHDOG_CYCLES = 40_000_000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                 clk;
  logic                                 rst_n;
  cfg_req_t                             cfg_req;
  cfg_rsp_t                             cfg_rsp;
  logic                                 tick;
  hsr_hdr_t          [PORT_N-1:0]       hdr;
  logic              [PORT_N-1:0]       admitted;
  hsr_fwd_verdict_t  [PORT_N-1:0]       fwd_verdict;
  hsr_end_req_t      [PORT_N-1:0]       end_req;
  hsr_host_verdict_t [PORT_N-1:0]       host_verdict;
  hsr_dd_count_t     [PORT_N-1:0]       count;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tbr_hsr_dd u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg_req),
      .o_cfg         (cfg_rsp),
      .i_tick_ms     (tick),
      .i_hdr         (hdr),
      .i_admitted    (admitted),
      .o_fwd_verdict (fwd_verdict),
      .i_end_req     (end_req),
      .o_host_verdict(host_verdict),
      .o_count       (count)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct {
    longint cycle;
    frame_c f;
  } sched_t;

  // an access in the order the table takes it
  typedef struct {
    longint take;
    int     source;
    frame_c f;
    bit     clearing;
  } access_m_t;

  hsr_dd_model model;
  longint      cycle;
  int          checks;
  int          errors;
  string       test_name;

  sched_t      sched_q   [SRC_N][$];
  sched_t      expect_q  [SRC_N][$];
  access_m_t   access_q  [$];
  longint      last_req  [SRC_N];
  longint      release_cycle;
  frame_c      log_q     [$];
  bit          release_req;
  longint      last_hdr  [PORT_N];
  longint      last_end  [PORT_N];
  frame_c      first_frame;

  // tick plan: from tick_base_cycle on, one tick every tick_period cycles
  longint      tick_period;
  longint      tick_base_cycle;
  longint      tick_base_count;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    #1;
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("%s @%0d: %s", test_name, cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // ===========================================================================
  // Time
  // ===========================================================================

  function automatic longint ticks_upto(longint c);
    if (tick_period == 0 || c < tick_base_cycle) return tick_base_count;
    return tick_base_count + (c - tick_base_cycle + 1) / tick_period;
  endfunction

  function automatic bit tick_at(longint c);
    return ticks_upto(c) != ticks_upto(c - 1);
  endfunction

  task automatic set_tick_period(longint period);
    longint from;
    from            = cycle + 1;
    tick_base_count = ticks_upto(from - 1);
    tick_base_cycle = from;
    tick_period     = period;
  endtask

  // ===========================================================================
  // Slot schedule of the specification
  // ===========================================================================

  function automatic longint phase(longint c);
    return (c - release_cycle) % M_PERIOD;
  endfunction

  // first cycle from request + 2 on that holds the source's read slot
  function automatic longint take_cycle(int source, longint request);
    longint c;
    c = request + 2;
    while (phase(c) != 2 * source) c++;
    return c;
  endfunction

  function automatic void add_access(access_m_t a);
    int at;
    at = access_q.size();
    for (int i = 0; i < access_q.size(); i++) begin
      if (access_q[i].take > a.take) begin
        at = i;
        break;
      end
    end
    access_q.insert(at, a);
  endfunction

  // takes every access that the table has taken by cycle c in slot order
  function automatic void run_model(longint c);
    while (access_q.size() != 0 && access_q[0].take <= c) begin
      access_m_t a;
      longint    now;
      a   = access_q.pop_front();
      now = ticks_upto(a.take + 1);
      if (a.source == SRC_SWEEP) model.sweep(now);
      else if (a.source < 2) model.header(a.f, now, a.clearing);
      else model.frame_end(a.f, now, a.clearing);
    end
  endfunction

  // sweeps are due every 2,048 cycles once the clear is over
  function automatic void plan_sweep(longint c);
    longint age;
    age = c - release_cycle;
    if (age >= M_CLEAR && (age % M_SWEEP_EVERY) == M_SWEEP_EVERY - 1) begin
      access_m_t a;
      longint    t;
      t = c + 1;
      while (phase(t) != 2 * SRC_SWEEP) t++;
      a.take     = t;
      a.source   = SRC_SWEEP;
      a.f        = null;
      a.clearing = 0;
      add_access(a);
    end
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  function automatic void drive(int source, frame_c f);
    access_m_t a;
    sched_t    e;
    int        port;
    port = source % 2;
    if (source < 2) begin
      hdr[port]      = f.hdr();
      admitted[port] = f.admitted;
    end else begin
      // the forward path flags a good frame that its verdict forwarded in time
      f.forwarded = f.good && !f.stomped && f.hdr_done && f.forward &&
          (cycle >= f.hdr_cycle + M_LATENCY + 1);
      end_req[port] = f.end_req();
    end
    a.take     = take_cycle(source, cycle);
    a.source   = source;
    a.f        = f;
    a.clearing = (cycle - release_cycle) < M_CLEAR;
    add_access(a);
    e.cycle = cycle + M_LATENCY;
    e.f     = f;
    expect_q[source].push_back(e);
  endfunction

  initial begin
    hdr      = '0;
    end_req  = '0;
    admitted = '0;
    tick     = 1'b0;
    forever begin
      @(negedge clk);
      hdr      = '0;
      end_req  = '0;
      admitted = $urandom();
      if (release_req) release_reset();
      tick     = rst_n && tick_at(cycle);
      if (rst_n) begin
        for (int source = 0; source < SRC_N; source++) begin
          if (sched_q[source].size() != 0 && sched_q[source][0].cycle < cycle) begin
            fail($sformatf("source %0d: request scheduled in the past", source));
            void'(sched_q[source].pop_front());
          end
          if (sched_q[source].size() != 0 && sched_q[source][0].cycle == cycle) begin
            sched_t s;
            s = sched_q[source].pop_front();
            drive(source, s.f);
          end
        end
        plan_sweep(cycle);
        run_model(cycle + 1);
      end
    end
  end

  // ===========================================================================
  // Checker
  // ===========================================================================

  // verdicts are registers, stable at the falling edge
  initial begin
    forever begin
      @(negedge clk);
      for (int port = 0; port < PORT_N; port++) begin
        check_fwd(port);
        check_host(port);
        if (count[port].fwd_dup != (fwd_verdict[port].valid && fwd_verdict[port].dup)) begin
          fail($sformatf("port %0d: fwd_dup count pulse without its verdict", port));
        end
        if (count[port].host_dup != (host_verdict[port].valid && host_verdict[port].dup)) begin
          fail($sformatf("port %0d: host_dup count pulse without its verdict", port));
        end
      end
    end
  end

  function automatic void check_fwd(int port);
    int source;
    source = SRC_HDR_A + port;
    if (expect_q[source].size() != 0 && expect_q[source][0].cycle == cycle) begin
      sched_t e;
      frame_c f;
      e = expect_q[source].pop_front();
      f = e.f;
      check(fwd_verdict[port].valid, $sformatf("port %0d: forward verdict missing", port));
      check(f.hdr_done, $sformatf("port %0d: model took no header access", port));
      check(fwd_verdict[port].forward == f.forward && fwd_verdict[port].refused == f.refused &&
              fwd_verdict[port].dup == f.fwd_dup, $sformatf(
            "port %0d seq %0d src %h: forward %0b refused %0b dup %0b, expected %0b %0b %0b",
            port,
            f.hdr_seq,
            f.src,
            fwd_verdict[port].forward,
            fwd_verdict[port].refused,
            fwd_verdict[port].dup,
            f.forward,
            f.refused,
            f.fwd_dup
            ));
    end else if (fwd_verdict[port].valid) begin
      fail($sformatf("port %0d: forward verdict without request", port));
    end
  endfunction

  function automatic void check_host(int port);
    int source;
    source = SRC_END_A + port;
    if (expect_q[source].size() != 0 && expect_q[source][0].cycle == cycle) begin
      sched_t e;
      frame_c f;
      e = expect_q[source].pop_front();
      f = e.f;
      check(host_verdict[port].valid, $sformatf("port %0d: host verdict missing", port));
      check(f.end_done, $sformatf("port %0d: model took no frame-end access", port));
      check(host_verdict[port].deliver == f.deliver && host_verdict[port].dup == f.host_dup,
            $sformatf(
            "port %0d seq %0d src %h row %s: deliver %0b dup %0b, expected %0b %0b",
            port,
            f.seq,
            f.src,
            f.row.name(),
            host_verdict[port].deliver,
            host_verdict[port].dup,
            f.deliver,
            f.host_dup
            ));
      log_q.push_back(f);
    end else if (host_verdict[port].valid) begin
      fail($sformatf("port %0d: host verdict without request", port));
    end
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  // earliest header cycle of a new frame on a port
  function automatic longint port_free(int port);
    longint c;
    c = cycle + 2;
    if (c < last_hdr[port] + M_SPACING) c = last_hdr[port] + M_SPACING;
    if (c < last_end[port] + 1) c = last_end[port] + 1;
    return c;
  endfunction

  function automatic longint end_free(int port, longint h);
    longint c;
    c = h + 1;
    if (c < last_end[port] + M_SPACING) c = last_end[port] + M_SPACING;
    return c;
  endfunction

  // schedules a frame with its header in cycle h and its end in cycle e
  task automatic send_at(frame_c f, longint h, longint e);
    sched_t s;
    int     port;
    port = f.port;
    if (h < port_free(port) || e < end_free(port, h)) begin
      fail($sformatf("port %0d: frame at %0d/%0d breaks the request spacing", port, h, e));
      h = port_free(port);
      if (e < end_free(port, h)) e = end_free(port, h);
    end
    f.hdr_cycle    = h;
    f.end_cycle    = e;
    last_hdr[port] = h;
    last_end[port] = e;
    s.cycle        = h;
    s.f            = f;
    sched_q[SRC_HDR_A+port].push_back(s);
    s.cycle = e;
    sched_q[SRC_END_A+port].push_back(s);
  endtask

  // a frame of len cycles from header to end, as soon as its port allows
  task automatic send(frame_c f, int len = 40);
    longint h;
    h = port_free(f.port);
    send_at(f, h, end_free(f.port, h) > h + len ? end_free(f.port, h) : h + len);
  endtask

  function automatic frame_c frame(int port, logic [47:0] src, logic [15:0] seq);
    frame_c f;
    f = new(port, src, seq);
    return f;
  endfunction

  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  // runs until every scheduled request has its verdict
  task automatic drain();
    bit busy;
    do begin
      busy = 0;
      for (int source = 0; source < SRC_N; source++) begin
        if (sched_q[source].size() != 0 || expect_q[source].size() != 0) busy = 1;
      end
      if (busy) @(posedge clk);
    end while (busy);
    wait_cycles(2);
  endtask

  // sends one frame and waits for both its verdicts
  task automatic one(frame_c f, int len = 40);
    send(f, len);
    drain();
  endtask

  // ===========================================================================
  // Configuration bus
  // ===========================================================================

  task automatic cfg(bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                     output bit err);
    @(negedge clk);
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr  = addr;
    cfg_req.wdata = wdata;
    do @(negedge clk); while (!cfg_rsp.ack);
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    @(negedge clk);
    cfg_req = '0;
    @(negedge clk);
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] wdata, bit exp_err = 0);
    logic [31:0] rdata;
    bit          err;
    cfg(1, addr, wdata, rdata, err);
    check(err == exp_err, $sformatf("write %h: err %0b", addr, err));
    if (!err && addr == ADDR_FORGET) model.forget = wdata[15:0];
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] rdata, input bit exp_err = 0);
    bit err;
    cfg(0, addr, 0, rdata, err);
    check(err == exp_err, $sformatf("read %h: err %0b", addr, err));
  endtask

  task automatic check_reg(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    check(rdata == expected, $sformatf("%s: read %0d, expected %0d", what, rdata, expected));
  endtask

  // Reads the counters away from a sweep, whose write could land between the
  // model's count and the read.
  task automatic check_counters(bit with_aged = 1);
    drain();
    while (((cycle - release_cycle) % M_SWEEP_EVERY) > M_SWEEP_EVERY - 400) @(posedge clk);
    check_reg(ADDR_OUT_OF_WINDOW, 32'(model.count[C_OOW]), "OUT_OF_WINDOW");
    check_reg(ADDR_TABLE_FULL, 32'(model.count[C_FULL]), "TABLE_FULL");
    check_reg(ADDR_NODE_NEW, 32'(model.count[C_NEW]), "NODE_NEW");
    check_reg(ADDR_STASH_USED, 32'(model.stash_used()), "STASH_USED");
    if (with_aged) check_reg(ADDR_AGED_OUT, 32'(model.count[C_AGED]), "AGED_OUT");
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The driver releases the reset at its next falling edge, so that a frame
  // given here has its header in the first cycle with the reset released.
  task automatic do_reset(int cycles = 4, frame_c first = null);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(cycles);
    first_frame = first;
    release_req = 1;
    wait (!release_req);
  endtask

  function automatic void release_reset();
    rst_n         = 1'b1;
    release_cycle = cycle;
    for (int source = 0; source < SRC_N; source++) begin
      sched_q[source].delete();
      expect_q[source].delete();
    end
    access_q.delete();
    for (int port = 0; port < PORT_N; port++) begin
      last_hdr[port] = cycle - M_SPACING - 2;
      last_end[port] = cycle - M_SPACING - 2;
    end
    model.reset();
    if (first_frame != null) begin
      sched_t s;
      int     port;
      port                  = first_frame.port;
      first_frame.hdr_cycle = cycle;
      first_frame.end_cycle = cycle + 40;
      last_hdr[port]        = cycle;
      last_end[port]        = cycle + 40;
      s.f                   = first_frame;
      s.cycle               = cycle;
      sched_q[SRC_HDR_A+port].push_back(s);
      s.cycle = cycle + 40;
      sched_q[SRC_END_A+port].push_back(s);
    end
    release_req = 0;
  endfunction

  task automatic wait_ready();
    while (cycle - release_cycle < M_CLEAR + 4) @(posedge clk);
  endtask

  // moves table time ahead by ms ticks quickly, with no request in flight
  task automatic advance_ms(longint ms, longint period = 16);
    longint target;
    drain();
    target = ticks_upto(cycle) + ms;
    set_tick_period(period);
    while (ticks_upto(cycle) < target) @(posedge clk);
    set_tick_period(0);
    wait_cycles(4);
  endtask

  `include "tb_hsr_dd_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    model           = new();
    rst_n           = 1'b0;
    cfg_req         = '0;
    checks          = 0;
    errors          = 0;
    tick_period     = 0;
    tick_base_cycle = 0;
    tick_base_count = 0;
    release_cycle   = 0;
    release_req     = 0;
    first_frame     = null;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    wait_cycles(3);
    do_reset();
    run_test(test_name);
    drain();
    wait_cycles(30);
    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
