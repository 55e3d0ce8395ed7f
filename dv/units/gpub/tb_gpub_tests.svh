// =============================================================================
// tb_gpub_tests.svh : test sequences of the publication scheduler testbench
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

// waits until the model has caught up and the pipeline is quiet
task automatic settle();
  wait_cycles(LAG + 40);
endtask

// compares the status words of p, read through a snapshot, with the model
task automatic check_status(input int p);
  logic [31:0] words[12];
  int          k;
  for (int w = 0; w < 12; w++) cfg_read(pub_addr(p, w), words[w]);
  wait_cycles(LAG + 2);
  k = (m_j[p] < K_LIMIT) ? m_j[p] : K_LIMIT;
  check(words[W_ST_NUM] == m_st[p], $sformatf("status %0d stNum %h vs %h", p, words[0], m_st[p]));
  check(words[W_SQ_NUM] == m_sq[p], $sformatf("status %0d sqNum %h vs %h", p, words[1], m_sq[p]));
  check(
      words[W_SCHED][5:0] == 6'(k) && words[W_SCHED][8] == m_cap[p] &&
          words[W_SCHED][16] == m_active[p] && words[W_SCHED][17] == m_enabled[p],
      $sformatf(
      "status %0d SCHED %h, k %0d cap %0b active %0b", p, words[2], k, m_cap[p], m_active[p]));
  if (m_active[p]) begin
    check({words[W_DUE_HI][15:0], words[W_DUE_LO]} == 48'(m_due[p]), $sformatf(
          "status %0d due %h%h vs %h", p, words[4], words[3], m_due[p]));
    check({words[W_STEP_HI][3:0], words[W_STEP_LO]} == 36'(m_step[p]), $sformatf(
          "status %0d step vs %0d", p, m_step[p]));
    check(words[W_TAL] == 32'(m_tal[p]), $sformatf(
          "status %0d TAL %0d vs %0d", p, words[5], m_tal[p]));
    check({words[W_EVENT_HI][15:0], words[W_EVENT_LO]} == 48'(m_E[p]), $sformatf(
          "status %0d event time vs %0d", p, m_E[p]));
  end
  check({words[W_T_SEC], words[W_T_FRAC]} == m_T[p], $sformatf(
        "status %0d T %h%h vs %h", p, words[8], words[9], m_T[p]));
endtask

task automatic enable_all(input int first, input int last);
  for (int p = first; p <= last; p++) cfg_write(R_ENABLE, 32'(p));
endtask

// ===========================================================================
// basic: one publication, exact copy times, trip latency
// ===========================================================================

task automatic test_basic();
  exact_mode = 1;
  cfg_write(R_UTC_OFFSET, 32'hFFFF_FFDB);  // -37 s
  cfg_write(R_QUALITY, 32'h0000_000A);
  pub_config(5, 4000, 256_000, 2, 1, 3);
  cfg_write(R_ENABLE, 32'd5);
  settle();

  // copies 0 to 21 of one state
  trip_pulse(8'h08);
  run_copies(5, 22);
  settle();
  check_status(5);

  // more trips at different phases of the clock
  for (int t = 0; t < 12; t++) begin
    int base;
    base = m_offers[5];
    @(cycle_done);
    #(0.1 + 0.13 * t);
    trip[3] = 1'b1;
    begin
      action_t act;
      act.kind      = A_TRIP;
      act.cycle     = (($realtime - edge_h[cyc%H]) < 1.739) ? cyc + 2 : cyc + 3;
      act.input_idx = 3;
      act.pin_time  = $realtime;
      actions.push_back(act);
    end
    last_activity = cyc;
    wait_cycles(5);
    trip_set(8'h08, 1'b0);
    settle();
    run_copies(5, base + 3);
  end
  settle();
  check_status(5);
  read_expect(R_EVENTS, 32'(m_events), "EVENTS");
  read_expect(R_DISPATCHES, 32'(accepted_count), "DISPATCHES");
endtask

// ===========================================================================
// multi_trip: several inputs at once, many publications on one input
// ===========================================================================

task automatic test_multi_trip();
  for (int p = 0; p < 20; p++) pub_config(p, 10_000, 80_000, 3, 1, 3);
  pub_config(20, 6000, 48_000, 1, 1, 0);
  pub_config(21, 7000, 56_000, 1, 1, 1);
  pub_config(22, 8000, 64_000, 1, 1, 2);
  pub_config(23, 9000, 72_000, 1, 1, 5);
  pub_config(24, 11_000, 88_000, 1, 1, 7);
  for (int p = 30; p < 34; p++) pub_config(p, 12_000, 24_000, 4);
  enable_all(0, 24);
  enable_all(30, 33);
  settle();

  // six inputs rise in the same cycle
  trip_set(8'b1010_1111, 1'b1);
  for (int p = 30; p < 34; p++) cfg_write(R_EVENT, 32'(p));
  wait_cycles(6);
  trip_set(8'b1010_1111, 1'b0);
  for (int p = 0; p < 25; p++) run_copies(p, 3);
  for (int p = 30; p < 34; p++) run_copies(p, 3);

  // new states while copies are pending
  trip_pulse(8'h08);
  trip_pulse(8'h21);
  for (int p = 0; p < 25; p++) run_copies(p, m_offers[p] + 2);
  settle();
  for (int p = 0; p < 34; p += 11) check_status(p);
  read_expect(R_EVENTS, 32'(m_events), "EVENTS");
endtask

// ===========================================================================
// event_offsets: an event at every cycle offset around a dispatch
// ===========================================================================

// monotonic time n cycles ahead of the current cycle, without jumps
function automatic longint future_mono(input int n);
  longint        ns;
  logic   [32:0] sum;
  logic   [31:0] frac;
  ns   = mono_ns;
  frac = mono_frac;
  for (int i = 0; i < n; i++) begin
    sum  = {1'b0, frac} + {1'b0, RATE_FRAC};
    frac = sum[31:0];
    ns   = (ns + 1 + longint'(sum[32])) & MONO_MOD_MASK;
  end
  return ns;
endfunction

task automatic test_event_offsets();
  force_low_until = 0;
  pub_config(9, 3000, 24_000, 3, 1, 6);
  pub_config(2, 5000, 40_000, 2, 1, 4);
  enable_all(9, 9);
  enable_all(2, 2);
  settle();
  // publication 2 stays idle, so nothing moves the dispatch of 9
  trip_pulse(8'h40);
  run_copies(9, 2);

  for (int stall = 0; stall < 2; stall++) begin
    for (int off = -6; off <= 26; off++) begin
      int     n;
      longint issue;
      // wait for a copy of 9 to be recorded, then aim at the next one
      run_copies(9, m_offers[9] + 1);
      wait_cycles(LAG + 2);
      n = 0;
      while (!reached(future_mono(n), m_due[9])) n++;
      // the dispatch would issue two cycles after monotonic time reaches the due time
      issue = cyc + n + 2;
      if (issue + off - 3 <= cyc + 1) continue;
      if (stall != 0) force_low_until = issue + 14;
      wait_cycles(int'(issue + off - 3 - cyc - 1));
      trip_set(8'h40, 1'b1);
      wait_cycles(4);
      trip_set(8'h40, 1'b0);
      wait_cycles(30);
      force_low_until = 0;
    end
  end
  settle();
  // the copy waits in the output register for offsets 2 to 13
  check(visible_withdrawals == 12, $sformatf(
        "%0d withdrawals seen, expected 12", visible_withdrawals));
  read_expect(R_EVENTS, 32'(m_events), "EVENTS");
  read_expect(R_DISPATCHES, 32'(accepted_count), "DISPATCHES");
endtask

// ===========================================================================
// backpressure: one frame in flight after every dispatch
// ===========================================================================

task automatic test_backpressure();
  ready_mode = RDY_FRAME;
  frame_min  = 40;
  frame_max  = 136;
  for (int p = 0; p < 16; p++) begin
    longint t_min;
    t_min = 2000 + 250 * p;
    pub_config(p, t_min, t_min << (2 + p % 3), 1 + p, 1, p % 8);
  end
  enable_all(0, 15);
  settle();
  trip_set(8'hFF, 1'b1);
  wait_cycles(5);
  trip_set(8'hFF, 1'b0);
  for (int round = 0; round < 40; round++) begin
    wait_cycles(500 + $urandom_range(3000));
    trip_pulse(8'(1 << $urandom_range(7)));
  end
  for (int p = 0; p < 16; p++) run_copies(p, m_offers[p] + 2, 0);
  settle();
  read_expect(R_DISPATCHES, 32'(accepted_count), "DISPATCHES");
endtask

// ===========================================================================
// wrap: stNum and sqNum wrap to 1
// ===========================================================================

task automatic test_wrap();
  exact_mode = 1;
  pub_config(2, 2000, 16_000, 1);
  pub_config(3, 2000, 16_000, 1);
  cfg_write(R_STG_ST_NUM, 32'hFFFF_FFFE);
  cfg_write(R_STG_SQ_NUM, 32'hFFFF_FFFD);
  cfg_write(R_PRESET, 32'd2);
  cfg_write(R_ENABLE, 32'd3);
  cfg_write(R_PRESET, 32'd3, 1'b1);  // enabled: refused
  settle();
  read_expect(pub_addr(2, W_ST_NUM), 32'hFFFF_FFFE, "preset stNum");
  read_expect(pub_addr(2, W_SQ_NUM), 32'hFFFF_FFFD, "preset sqNum");

  cfg_write(R_ENABLE, 32'd2);
  cfg_write(R_RESUME, 32'd2);
  run_copies(2, 5);  // sqNum FFFFFFFD, FFFFFFFE, FFFFFFFF, 1, 2
  settle();
  check_status(2);

  cfg_write(R_EVENT, 32'd2);  // stNum FFFFFFFF
  run_copies(2, m_offers[2] + 3);
  cfg_write(R_EVENT, 32'd2);  // stNum 1
  run_copies(2, m_offers[2] + 3);
  settle();
  check_status(2);
  check(m_st[2] == 32'd1, "stNum did not wrap to 1");
endtask

// ===========================================================================
// long_tmax: 60 s and the largest t_max, across the 2^48 wrap
// ===========================================================================

task automatic test_long_tmax();
  // place monotonic time 200 s before the 48-bit wrap
  mono_jump = ((64'h1_0000_0000_0000 - 64'd200_000_000_000) - mono_ns) & MONO_MOD_MASK;
  wait_cycles(4);
  pub_config(1, 1, 60_000_000_000, 255);
  pub_config(2, 64'h8_0000_0000, TIME_MAX, 255);
  pub_config(3, TIME_MAX, TIME_MAX, 7);
  pub_config(4, 1000, 60_000_000_000, 200);
  enable_all(1, 4);
  settle();
  for (int p = 1; p <= 4; p++) cfg_write(R_EVENT, 32'(p));
  run_copies(1, 20);
  settle();
  for (int p = 1; p <= 4; p++) check_status(p);
  run_copies(1, 42);
  run_copies(2, 5);
  run_copies(3, 4);
  run_copies(4, 30);
  settle();
  for (int p = 1; p <= 4; p++) check_status(p);
  check(m_j[1] > 37, "k did not reach saturation");
endtask

// ===========================================================================
// ptp_step: PTP steps never move pending copies
// ===========================================================================

task automatic test_ptp_step();
  exact_mode = 1;
  cfg_write(R_UTC_OFFSET, 32'd5);
  pub_config(4, 5000, 40_000, 2, 1, 2);
  enable_all(4, 4);
  settle();
  trip_pulse(8'h04);
  run_copies(4, 3, 0);
  ptp_step = -500_000_000;
  run_copies(4, 6, 0);
  ptp_step = 300_000_000;
  run_copies(4, 9, 0);
  // a new state takes the stepped PTP time
  ptp_step = -1_200_000_000;
  wait_cycles(50);
  trip_pulse(8'h04);
  run_copies(4, m_offers[4] + 5, 0);
  cfg_write(R_QUALITY, 32'h0000_008A);
  cfg_write(R_EVENT, 32'd4);
  run_copies(4, m_offers[4] + 3, 0);
  settle();
  check_status(4);
endtask

// ===========================================================================
// disable_resume
// ===========================================================================

task automatic test_disable_resume();
  force_low_until = 0;
  exact_mode      = 1;
  pub_config(6, 3000, 12_000, 2, 1, 1);
  pub_config(7, 3000, 12_000, 2, 1, 1);
  enable_all(6, 6);
  settle();
  trip_pulse(8'h02);
  run_copies(6, 4, 0);

  // disable while the next copy waits for tbr_tx
  begin
    int n;
    wait_cycles(LAG + 2);
    n = 0;
    while (!reached(future_mono(n), m_due[6])) n++;
    force_low_until = cyc + n + 40;
    wait_cycles(n + 8);
    cfg_write(R_DISABLE, 32'd6);
    wait_cycles(40);
  end
  settle();
  check(m_offers[6] == 5, "copy not withdrawn by the disable");
  check_status(6);

  // nothing happens while disabled, from trips or EVENT
  trip_pulse(8'h02);
  cfg_write(R_EVENT, 32'd6);
  wait_cycles(4000);
  check(m_offers[6] == 5, "disabled publication sent a copy");

  // enable alone sends nothing, resume restarts the current state
  cfg_write(R_ENABLE, 32'd6);
  wait_cycles(4000);
  check(m_offers[6] == 5, "enable alone sent a copy");
  cfg_write(R_RESUME, 32'd6);
  run_copies(6, 9, 0);
  settle();
  check_status(6);

  // resume of a publication that never had an event does nothing
  cfg_write(R_ENABLE, 32'd7);
  cfg_write(R_RESUME, 32'd7);
  wait_cycles(3000);
  check(m_offers[7] == 0, "resume without a state sent a copy");

  // a trip edge in the issue cycle of a disable is dropped
  begin
    longint start;
    @(cycle_done);
    start = cyc + 2;
    fork
      begin
        wait_cycles(0);
        trip_set(8'h02, 1'b1);  // changes in cycle start - 1, rises in start + 1
      end
      begin
        wait_cycles(1);
        cfg_write(R_DISABLE, 32'd6);
      end
    join
    trip_set(8'h02, 1'b0);
  end
  settle();
  check_status(6);
  check_status(7);
  read_expect(R_WITHDRAWALS, 32'(visible_withdrawals), "WITHDRAWALS");
endtask

// ===========================================================================
// reset: reset in mid-run, access in the first cycle after it
// ===========================================================================

task automatic test_reset();
  ready_mode = RDY_RANDOM;
  frame_max  = 136;
  for (int round = 0; round < 3; round++) begin
    for (int p = 0; p < 8; p++) pub_config(p * 7, 2000 + 300 * p, 20_000, 2, 1, p);
    for (int p = 0; p < 8; p++) cfg_write(R_ENABLE, 32'(p * 7));
    cfg_write(R_UTC_OFFSET, 32'd12);
    settle();
    trip_set(8'hFF, 1'b1);
    wait_cycles(4);
    trip_set(8'hFF, 1'b0);
    wait_cycles(200 + $urandom_range(3000));

    do_reset(1 + round * 3);
    // first cycle after the reset: answered once the clearing ends
    begin
      logic   [31:0] value;
      longint        start;
      start = cyc;
      cfg_read(R_LEAD, value);
      check(value == 32'(LEAD_NS), "LEAD after reset");
      check(cyc - start >= SWEEP_CYCLES, "access answered before the tables were cleared");
    end
    read_expect(R_UTC_OFFSET, 0, "UTC_OFFSET after reset");
    read_expect(R_ENABLED_LO, 0, "ENABLED_LO after reset");
    read_expect(R_ACTIVE_LO, 0, "ACTIVE_LO after reset");
    read_expect(R_EVENTS, 0, "EVENTS after reset");
    read_expect(R_STG_TMIN_LO, 0, "staging after reset");
    read_expect(pub_addr(7, W_ST_NUM), 0, "stNum after reset");
    read_expect(pub_addr(7, W_CFG + 1), 0, "configuration after reset");
    // trips find every publication disabled
    trip_pulse(8'hFF);
    wait_cycles(400);
  end
endtask

// ===========================================================================
// regs: register map, access rules and errors
// ===========================================================================

task automatic test_regs();
  logic [31:0] value;
  logic [15:0] bad   [12];

  // reset values
  read_expect(R_LEAD, 32'(LEAD_NS), "LEAD");
  read_expect(R_UTC_OFFSET, 0, "UTC_OFFSET");
  read_expect(R_QUALITY, 0, "QUALITY");
  read_expect(R_EVENTS, 0, "EVENTS");
  read_expect(R_DISPATCHES, 0, "DISPATCHES");
  read_expect(R_WITHDRAWALS, 0, "WITHDRAWALS");
  read_expect(R_ENABLED_LO, 0, "ENABLED_LO");
  read_expect(R_ENABLED_HI, 0, "ENABLED_HI");
  read_expect(R_ACTIVE_LO, 0, "ACTIVE_LO");
  read_expect(R_ACTIVE_HI, 0, "ACTIVE_HI");
  for (int w = 0; w < 12; w++) read_expect(R_STG_LANS + 16'(4 * w), 0, "staging reset");

  // read and write with field masks
  cfg_write(R_UTC_OFFSET, 32'h8765_4321);
  read_expect(R_UTC_OFFSET, 32'h8765_4321, "UTC_OFFSET");
  cfg_write(R_QUALITY, 32'hFFFF_FFFF);
  read_expect(R_QUALITY, 32'h0000_00FF, "QUALITY mask");
  begin
    logic [31:0] masks[12] = '{
        32'h3,
        32'hFFFF_FFFF,
        32'hF,
        32'hFFFF_FFFF,
        32'hF,
        32'hFF,
        32'h01FF_01FF,
        32'h01FF_01FF,
        32'h3FF,
        32'h107,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF
    };
    for (int w = 0; w < 12; w++) begin
      cfg_write(R_STG_LANS + 16'(4 * w), 32'hFFFF_FFFF);
      read_expect(R_STG_LANS + 16'(4 * w), masks[w], "staging mask");
      cfg_write(R_STG_LANS + 16'(4 * w), 32'h0);
    end
  end

  // read-only registers refuse writes, write-only ones read zero
  cfg_write(R_LEAD, 32'h1, 1'b1);
  cfg_write(R_EVENTS, 32'h1, 1'b1);
  cfg_write(R_DISPATCHES, 32'h1, 1'b1);
  cfg_write(R_WITHDRAWALS, 32'h1, 1'b1);
  cfg_write(R_ENABLED_LO, 32'h1, 1'b1);
  cfg_write(R_ACTIVE_HI, 32'h1, 1'b1);
  cfg_write(pub_addr(3, W_ST_NUM), 32'h1, 1'b1);
  cfg_write(pub_addr(3, W_CFG), 32'h1, 1'b1);
  for (int a = 0; a < 6; a++) begin
    cfg_read(R_COMMIT + 16'(4 * a), value);
    check(value == 0, "write-only register read as nonzero");
  end
  read_expect(R_LEAD, 32'(LEAD_NS), "LEAD after refused write");

  // unimplemented offsets
  bad = '{
      16'h0004,
      16'h001C,
      16'h0030,
      16'h00FC,
      16'h0130,
      16'h0218,
      16'h0FFC,
      16'h1030,
      16'h103C,
      16'h1068,
      16'h107C,
      16'h3000
  };
  for (int i = 0; i < 12; i++) begin
    cfg_read(bad[i], value, 1'b1);
    check(value == 0, $sformatf("unimplemented %h read as nonzero", bad[i]));
    cfg_write(bad[i], 32'hFFFF_FFFF, 1'b1);
  end
  cfg_read(16'hFFFC, value, 1'b1);

  // commit checks t_min and t_max
  cfg_write(R_STG_TMIN_LO, 0);
  cfg_write(R_STG_TMAX_LO, 100);
  cfg_write(R_COMMIT, 32'd4, 1'b1);
  cfg_write(R_STG_TMIN_LO, 200);
  cfg_write(R_COMMIT, 32'd4, 1'b1);
  cfg_write(R_STG_TMAX_HI, 1);
  cfg_write(R_COMMIT, 32'd4);
  read_expect(pub_addr(4, W_CFG + 1), 200, "committed t_min");
  read_expect(pub_addr(4, W_CFG + 3), 100, "committed t_max low");
  read_expect(pub_addr(4, W_CFG + 4), 1, "committed t_max high");
  read_expect(pub_addr(5, W_CFG + 1), 0, "other publication untouched");

  // full configuration readback
  pub_config(11, 64'h3_1234_5678, 64'h7_8765_4321, 77, 1, 5, 2'b10, 333);
  read_expect(pub_addr(11, W_CFG + 0), 32'h2, "LANS readback");
  read_expect(pub_addr(11, W_CFG + 1), 32'h1234_5678, "T_MIN_LO readback");
  read_expect(pub_addr(11, W_CFG + 2), 32'h3, "T_MIN_HI readback");
  read_expect(pub_addr(11, W_CFG + 3), 32'h8765_4321, "T_MAX_LO readback");
  read_expect(pub_addr(11, W_CFG + 4), 32'h7, "T_MAX_HI readback");
  read_expect(pub_addr(11, W_CFG + 5), 32'd77, "TAL_MULT readback");
  read_expect(pub_addr(11, W_CFG + 6), {7'd0, 9'(66 + 11), 7'd0, 9'(60 + 11)}, "OFF_A readback");
  read_expect(pub_addr(11, W_CFG + 7), {7'd0, 9'(50 + 11), 7'd0, 9'(30 + 11)}, "OFF_B readback");
  read_expect(pub_addr(11, W_CFG + 8), 32'd333, "LENGTH readback");
  read_expect(pub_addr(11, W_CFG + 9), 32'h105, "TRIP readback");

  // enable and active masks, read atomically
  pub_config(40, 5000, 40_000, 1);
  cfg_write(R_ENABLE, 32'd3);
  cfg_write(R_ENABLE, 32'd40);
  cfg_write(R_ENABLE, 32'h0000_0FC0 | 32'd40);  // upper bits ignored
  read_expect(R_ENABLED_LO, 32'h0000_0008, "ENABLED_LO");
  read_expect(R_ENABLED_HI, 32'h0000_0100, "ENABLED_HI");
  cfg_write(R_EVENT, 32'd40);
  wait_cycles(30);
  read_expect(R_ACTIVE_LO, 0, "ACTIVE_LO");
  read_expect(R_ACTIVE_HI, 32'h0000_0100, "ACTIVE_HI");

  // a higher word of another publication takes its own snapshot
  settle();
  read_expect(pub_addr(3, W_ST_NUM), 0, "stNum of 3");
  read_expect(pub_addr(40, W_SQ_NUM), 32'(m_sq[40]), "sqNum of 40 without its stNum read");
  read_expect(pub_addr(40, W_ST_NUM), 32'd1, "stNum of 40");

  // a withdrawal: the copy waits for tbr_tx when the next event comes
  force_low_until = cyc + 3000;
  run_copies(40, m_offers[40] + 1, 0);
  cfg_write(R_EVENT, 32'd40);
  wait_cycles(20);
  force_low_until = 0;
  settle();
  read_expect(R_WITHDRAWALS, 32'(visible_withdrawals), "WITHDRAWALS");
  check(visible_withdrawals == 1, "withdrawal not seen");
  read_expect(R_EVENTS, 32'(m_events), "EVENTS");
  read_expect(R_DISPATCHES, 32'(accepted_count), "DISPATCHES");
  check_status(40);
endtask

// ===========================================================================
// tal_frac: TAL and T fraction at their rounding boundaries
// ===========================================================================

task automatic test_tal_frac();
  int mults[8] = '{1, 2, 3, 7, 64, 125, 200, 255};
  pub_config(12, 1000, 1000, 1, 1, 0);
  cfg_write(R_ENABLE, 32'd12);
  settle();

  // TAL of copy 0 is ceil(tal_mult * min(t_min, t_max) / 10^6)
  for (int i = 0; i < 240; i++) begin
    longint mult;
    longint interval;
    longint target;
    mult = mults[i%8];
    case (i % 6)
      0, 1, 2: begin
        // tal_mult * interval one below, at or one above a whole millisecond
        for (int tries = 0; tries < 40; tries++) begin
          target = longint'($urandom_range(int'(mult) * 68_000)) * 1_000_000 + (i % 3) - 1;
          if (target % mult == 0) break;
        end
        interval = target / mult;
      end
      3:       interval = TIME_MAX - longint'($urandom_range(1000));
      4:       interval = longint'($urandom_range(999_999)) + 1;
      default: interval = {longint'($urandom) << 4} & TIME_MAX;
    endcase
    if (interval < 1) interval = 1;
    if (interval > TIME_MAX) interval = TIME_MAX;
    cfg_write(R_STG_TMIN_LO, interval[31:0]);
    cfg_write(R_STG_TMIN_HI, 32'(interval[35:32]));
    cfg_write(R_STG_TMAX_LO, interval[31:0]);
    cfg_write(R_STG_TMAX_HI, 32'(interval[35:32]));
    cfg_write(R_STG_TALMULT, 32'(mult));
    cfg_write(R_COMMIT, 32'd12);
    cfg_write(R_EVENT, 32'd12);
    wait_cycles(60);
  end

  // T fraction around the points where it changes
  for (int i = 0; i < 300; i++) begin
    longint m;
    longint ns;
    m  = longint'($urandom_range(16_777_215));
    ns = (m * 1_000_000_000 + 16_777_215) / 16_777_216;  // first ns of fraction m
    ns = ns - (i % 2);
    if (i == 0) ns = 0;
    if (i == 1) ns = 999_999_999;
    if (ns < 0) ns = 0;
    @(cycle_done);
    // the pin changes in the next cycle and the event issues three cycles later
    ptp_force_cycle = cyc + 4;
    ptp_force_ns    = ns;
    trip_set(8'h01, 1'b1);
    wait_cycles(3);
    trip_set(8'h01, 1'b0);
    wait_cycles(50);
  end
  settle();
  check_status(12);
endtask

// ===========================================================================
// random: everything at once
// ===========================================================================

task automatic test_random();
  int iterations;
  ready_mode = RDY_RANDOM;
  frame_max  = 136;
  if (!$value$plusargs("ITER=%d", iterations)) iterations = 400;
  for (int p = 0; p < PUBS; p++) begin
    longint t_min;
    t_min = 1500 + longint'($urandom_range(30_000));
    pub_config(p, t_min, t_min << $urandom_range(4), 1 + $urandom_range(254), $urandom_range(3
               ) != 0, $urandom_range(7), 2'($urandom_range(3)), 64 + $urandom_range(400));
  end
  for (int p = 0; p < PUBS; p++) if ($urandom_range(7) != 0) cfg_write(R_ENABLE, 32'(p));
  settle();
  for (int i = 0; i < iterations; i++) begin
    int pick;
    int p;
    pick = $urandom_range(99);
    p    = $urandom_range(PUBS - 1);
    if (pick < 30) begin
      trip_pulse(8'($urandom_range(255)), 2 + $urandom_range(6));
    end else if (pick < 45) begin
      cfg_write(R_EVENT, 32'(p));
    end else if (pick < 50) begin
      cfg_write(R_DISABLE, 32'(p));
    end else if (pick < 58) begin
      cfg_write(R_ENABLE, 32'(p));
    end else if (pick < 64) begin
      cfg_write(R_RESUME, 32'(p));
    end else if (pick < 70) begin
      longint t_min;
      t_min = 1500 + longint'($urandom_range(30_000));
      pub_config(p, t_min, t_min << $urandom_range(4), 1 + $urandom_range(254), $urandom_range(3
                 ) != 0, $urandom_range(7));
    end else if (pick < 75) begin
      logic [31:0] value;
      cfg_read(pub_addr(p, $urandom_range(11)), value);
    end else if (pick < 78) begin
      cfg_write(R_UTC_OFFSET, $urandom);
      cfg_write(R_QUALITY, $urandom);
    end else if (pick < 80) begin
      ptp_step = longint'($urandom_range(2_000_000_000)) - 1_000_000_000;
    end else begin
      wait_cycles(50 + $urandom_range(2000));
    end
  end
  wait_cycles(20_000);
  settle();
  read_expect(R_EVENTS, 32'(m_events), "EVENTS");
  read_expect(R_DISPATCHES, 32'(accepted_count), "DISPATCHES");
endtask
