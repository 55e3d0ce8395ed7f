// =============================================================================
// tb_dd.sv : unit testbench of tbr_dd
// =============================================================================

module tb_dd;

  import tbr_pkg::*;
  import tb_dd_pkg::*;

  localparam longint WATCHDOG_CYCLES = 12_000_000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                     clk;
  logic                     rst_n;
  cfg_req_t                 cfg_req;
  cfg_rsp_t                 cfg_rsp;
  logic                     tick;
  dd_req_t     [PORT_N-1:0] req;
  dd_verdict_t [PORT_N-1:0] verdict;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  tbr_dd u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cfg    (cfg_req),
      .o_cfg    (cfg_rsp),
      .i_tick_ms(tick),
      .i_req    (req),
      .o_verdict(verdict)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct {
    longint     cycle;
    verdict_m_t v;
  } expect_t;

  typedef struct {
    longint  cycle;
    int      port;
    dd_req_t r;
  } sched_t;

  dd_model    model;
  mac_maker   maker;
  longint     cycle;
  int         checks;
  int         errors;
  string      test_name;

  expect_t    expect_q        [PORT_N] [$];
  sched_t     sched_q         [PORT_N] [$];
  longint     last_req        [PORT_N];
  longint     last_take;
  longint     release_cycle;

  // tick plan: from tick_base_cycle on, one tick every tick_period cycles
  longint     tick_period;
  longint     tick_base_cycle;
  longint     tick_base_count;

  // last verdict seen per port, for directed checks
  verdict_m_t seen_v          [PORT_N];

  // verdicts of the design in the order they came, for delivery counts
  typedef struct {
    int         port;
    verdict_m_t v;
  } logged_t;

  logged_t log_q[$];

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

  // changes the tick plan from the next cycle on
  task automatic set_tick_period(longint period);
    longint from;
    from            = cycle + 1;
    tick_base_count = ticks_upto(from - 1);
    tick_base_cycle = from;
    tick_period     = period;
  endtask

  // ===========================================================================
  // Driver and checker
  // ===========================================================================

  // The model takes requests in arbitration order, which is the order in
  // which they are driven with port A first in a cycle. The table takes an
  // access at most every second cycle, from the second cycle after the
  // request, and judges it with the table time two cycles later.
  function automatic void model_take(int port, dd_req_t r, longint c);
    expect_t e;
    longint  now;
    longint  take;
    take = c + 2;
    if (take < last_take + 2) take = last_take + 2;
    check(take - (c + 2) <= 2, $sformatf("port %0d: request waits %0d cycles", port, take - c - 2));
    last_take = take;
    now       = ticks_upto(take + 1);
    e.cycle   = c + M_LATENCY;
    e.v       = model.decide(port, r, now, (c - release_cycle) < M_CLEAR);
    expect_q[port].push_back(e);
  endfunction

  initial begin
    req  = '0;
    tick = 1'b0;
    forever begin
      @(negedge clk);
      req  = '0;
      tick = rst_n && tick_at(cycle);
      if (rst_n) begin
        for (int port = 0; port < PORT_N; port++) begin
          if (sched_q[port].size() != 0 && sched_q[port][0].cycle == cycle) begin
            sched_t s;
            s         = sched_q[port].pop_front();
            req[port] = s.r;
            model_take(port, s.r, cycle);
          end
          if (sched_q[port].size() != 0 && sched_q[port][0].cycle < cycle) begin
            fail($sformatf("port %0d: request scheduled in the past", port));
            void'(sched_q[port].pop_front());
          end
        end
      end
    end
  end

  // verdicts are registers, stable at the falling edge
  initial begin
    forever begin
      @(negedge clk);
      for (int port = 0; port < PORT_N; port++) begin
        if (expect_q[port].size() != 0 && expect_q[port][0].cycle == cycle) begin
          expect_t e;
          e = expect_q[port].pop_front();
          check(verdict[port].valid, $sformatf("port %0d: verdict missing", port));
          if (verdict[port].valid) begin
            check(
                verdict[port].host_accept == e.v.host && verdict[port].sub_accept == e.v.sub &&
                  verdict[port].prp == e.v.prp && verdict[port].wrong_lan == e.v.wrong &&
                  verdict[port].lan_id == e.v.lan_id && verdict[port].seq == e.v.seq,
                $sformatf(
                "port %0d seq %0d: host %0b sub %0b prp %0b wrong %0b lan %h, expected host %0b sub %0b prp %0b wrong %0b lan %h",
                port,
                e.v.seq,
                verdict[port].host_accept,
                verdict[port].sub_accept,
                verdict[port].prp,
                verdict[port].wrong_lan,
                verdict[port].lan_id,
                e.v.host,
                e.v.sub,
                e.v.prp,
                e.v.wrong,
                e.v.lan_id
                ));
          end
          seen_v[port] = e.v;
          if (verdict[port].valid) begin
            logged_t l;
            l.port     = port;
            l.v.valid  = 1'b1;
            l.v.host   = verdict[port].host_accept;
            l.v.sub    = verdict[port].sub_accept;
            l.v.prp    = verdict[port].prp;
            l.v.wrong  = verdict[port].wrong_lan;
            l.v.lan_id = verdict[port].lan_id;
            l.v.seq    = verdict[port].seq;
            log_q.push_back(l);
          end
        end else if (verdict[port].valid) begin
          fail($sformatf("port %0d: verdict without request", port));
        end
      end
    end
  end

  // schedules a request; the port spacing is kept by moving it later
  task automatic send_at(int port, longint at, dd_req_t r);
    sched_t s;
    if (at < last_req[port] + M_SPACING) at = last_req[port] + M_SPACING;
    last_req[port] = at;
    s.cycle        = at;
    s.port         = port;
    s.r            = r;
    sched_q[port].push_back(s);
  endtask

  // both LANs send one frame, LAN B skew cycles after LAN A (negative: before)
  task automatic send_pair(logic [47:0] mac, logic [15:0] seq, int skew, bit st_a = 1,
                           bit st_b = 1);
    longint base_cycle;
    base_cycle = cycle + 2;
    for (int port = 0; port < PORT_N; port++) begin
      if (last_req[port] + M_SPACING > base_cycle) base_cycle = last_req[port] + M_SPACING;
    end
    if (skew < 0) base_cycle += -skew;
    send_at(0, base_cycle, make_req(mac, seq, 4'hA, 1, st_a));
    send_at(1, base_cycle + skew, make_req(mac, seq, 4'hB, 1, st_b));
  endtask

  task automatic send_one(int port, logic [47:0] mac, logic [15:0] seq, bit st = 1);
    send_at(port, cycle + 2, make_req(mac, seq, (port == 0) ? 4'hA : 4'hB, 1, st));
  endtask

  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  // runs until every scheduled request has its verdict
  task automatic drain();
    while (sched_q[0].size() != 0 || sched_q[1].size() != 0 || expect_q[0].size() != 0 ||
           expect_q[1].size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(2);
  endtask

  // sends and waits for the verdict of one request, then checks it
  task automatic one(int port, logic [47:0] mac, logic [15:0] seq, bit st, bit exp_sub,
                     bit exp_host, string what);
    send_one(port, mac, seq, st);
    drain();
    check(seen_v[port].sub == exp_sub && seen_v[port].host == exp_host, $sformatf(
          "%s: sub %0b host %0b, expected %0b %0b",
          what,
          seen_v[port].sub,
          seen_v[port].host,
          exp_sub,
          exp_host
          ));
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
    if (!err && addr == ADDR_CTRL) model.enable = wdata[0];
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

  // compares the counters with the model; the aged-out count is left out
  task automatic check_counters();
    drain();
    wait_cycles(4);
    check_reg(ADDR_DUPLICATE, 32'(model.count[C_DUP]), "DUPLICATE");
    check_reg(ADDR_OUT_OF_WINDOW, 32'(model.count[C_OOW]), "OUT_OF_WINDOW");
    check_reg(ADDR_WRONG_LAN, 32'(model.count[C_WRONG]), "WRONG_LAN");
    check_reg(ADDR_TABLE_FULL, 32'(model.count[C_FULL]), "TABLE_FULL");
    check_reg(ADDR_NODE_NEW, 32'(model.count[C_NEW]), "NODE_NEW");
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic do_reset(int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    for (int port = 0; port < PORT_N; port++) begin
      sched_q[port].delete();
      expect_q[port].delete();
    end
    wait_cycles(cycles);
    @(negedge clk);
    rst_n         = 1'b1;
    release_cycle = cycle;
    last_take     = cycle - 4;
    sched_q[0].delete();
    sched_q[1].delete();
    for (int port = 0; port < PORT_N; port++) begin
      expect_q[port].delete();
      last_req[port] = cycle - M_SPACING;
    end
    model.reset();
  endtask

  task automatic wait_ready();
    while (cycle - release_cycle < M_CLEAR + 4) @(posedge clk);
  endtask

  // moves table time ahead by ms ticks quickly, with no request in flight
  task automatic advance_ms(longint ms, longint period = 20);
    longint target;
    drain();
    target = ticks_upto(cycle) + ms;
    set_tick_period(period);
    while (ticks_upto(cycle) < target) @(posedge clk);
    set_tick_period(0);
    wait_cycles(4);
  endtask

  `include "tb_dd_tests.svh"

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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    wait_cycles(3);
    do_reset();
    run_test(test_name);
    drain();
    wait_cycles(20);
    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
