// =============================================================================
// tb_gsub_scenarios.svh : test sequences of tb_gsub
// =============================================================================

// ---------------------------------------------------------------------------
// Shared tasks
// ---------------------------------------------------------------------------

task automatic wait_us(longint target);
  while (m_now < target) @(posedge i_clk);
endtask

task automatic drain_if_needed();
  if (m_ev_queued >= 8) drain_events();
endtask

// the cycle in which a subscription's dataset or quality first differs from
// the values given, sampled between clock edges
task automatic wait_change(int s, logic [31:0] data, logic [2:0] quality, output longint at);
  int guard;
  guard = 0;
  forever begin
    @(negedge i_clk);
    if (sub_data[s] !== data || sub_quality[s] !== quality) break;
    guard++;
    if (guard > 5000) begin
      fail($sformatf("subscription %0d never changed", s));
      break;
    end
  end
  at = cycle;
endtask

// ---------------------------------------------------------------------------
// Register rules and every walker case through the whole unit
// ---------------------------------------------------------------------------

task automatic test_walk();
  logic [31:0] value;

  tick_on     = 1'b1;
  tick_period = 575;

  // access rules
  rd_check(REG_INFO, INFO_VALUE, "info");
  rd_check(REG_STG_TAGS, 32'h0000_AB61, "staging tags after reset");
  rd_check(REG_STG_CONFIG, 32'h0, "staging config after reset");
  rd_check(REG_SUB_COMMAND, 32'h0, "command read");
  rd_check(REG_EVQ_ENTRY0, 32'h0, "empty queue");
  rd_check(REG_EVQ_STATUS, 32'h0, "queue status after reset");
  wr(REG_INFO, 32'h1, 1'b1);
  wr(REG_NOW_US, 32'h1, 1'b1);
  wr(REG_EVQ_ENTRY0, 32'h1, 1'b1);
  wr(REG_SUB_STATUS + 16'h0010, 32'h1, 1'b1);
  rd(16'h0008, value, 1'b1);
  wr(16'h0200, 32'h1, 1'b1);
  rd(16'h1800, value, 1'b1);
  rd(16'hFFFC, value, 1'b1);
  wr(REG_STG_CONFIG, 32'h0000_2101, 1'b1);
  rd_check(REG_STG_CONFIG, 32'h0, "staging config after a refused write");
  wr(REG_SUB_COMMAND, 32'h0000_0200, 1'b1);
  wr(REG_SUB_COMMAND, 32'h0000_0300, 1'b1);
  wr(REG_STG_MEMBER + 16'h3C, 32'hDEAD_BEEF);
  rd_check(REG_STG_MEMBER + 16'h3C, 32'hDEAD_BEEF, "staging member");

  // subscription c uses configuration c
  for (int c = 0; c < GSUB_CONFIG_N; c++) configure(c, c);
  for (int c = 0; c < GSUB_CONFIG_N; c++) begin
    wr(REG_STG_CONFIG, 32'h0);
    wr(REG_SUB_COMMAND, {22'b0, CMD_LOAD, 1'b0, 7'(c)});
    rd_check(REG_STG_CONFIG, {18'b0, cfg_word(c, 0) [21:16], 7'b0, cfg_word(c, 0) [24]}, $sformatf(
             "loaded config %0d", c));
    rd_check(REG_STG_TAGS, {16'b0, cfg_word(c, 0) [15:0]}, $sformatf("loaded tags %0d", c));
    for (int k = 0; k < 16; k++) begin
      rd_check(REG_STG_MEMBER + 16'(4 * k), cfg_word(c, 1 + k), $sformatf(
               "loaded member word %0d of config %0d", k, c));
    end
  end

  // every walker case in order, ports alternating, all accepted
  for (int f = GSUB_G_WALK; f < GSUB_G_SEQ; f++) begin
    send(f % 2, f, rec_cfg(f));
    wait_queue_below(f % 2, 2);
    drain_if_needed();
  end
  wait_ports_idle();
  compare_outputs(cycle);
  drain_events();

  // again with random ports, refusals and copies on both ports
  for (int f = GSUB_G_WALK; f < GSUB_G_SEQ; f++) begin
    int p;
    p = $urandom_range(1);
    if ($urandom_range(3) == 0) begin
      send(0, f, rec_cfg(f), 1'b1, f);
      send(1, f, rec_cfg(f), 1'b1, f, -1, -1, 0, 0, 1'b0, $urandom_range(8));
    end else begin
      send(p, f, rec_cfg(f), $urandom_range(3) != 0);
    end
    wait_queue_below(0, 2);
    wait_queue_below(1, 2);
    drain_if_needed();
  end
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Element headers that reach the end of their parent
// ---------------------------------------------------------------------------

// Both ports walk every frame of the group at once, each port with its own
// subscriptions, and the state is checked after every frame, so a frame
// committed after a malformed or cut-off one is checked too.
task automatic test_header();
  int sub_of[PORT_N][GSUB_CONFIG_N];

  tick_on     = 1'b1;
  tick_period = 575;
  for (int p = 0; p < PORT_N; p++) begin
    for (int c = 0; c < GSUB_CONFIG_N; c++) sub_of[p][c] = 16 * p + c;
  end
  for (int f = GSUB_G_HEADER; f < GSUB_G_SEQ; f++) begin
    for (int p = 0; p < PORT_N; p++) begin
      if (m_cfg[sub_of[p][rec_cfg(f)]] < 0) configure(sub_of[p][rec_cfg(f)], rec_cfg(f));
    end
  end

  for (int f = GSUB_G_HEADER; f < GSUB_G_SEQ; f++) begin
    for (int p = 0; p < PORT_N; p++) send(p, f, sub_of[p][rec_cfg(f)]);
    wait_ports_idle();
    compare_outputs(cycle);
    for (int p = 0; p < PORT_N; p++) check_status(sub_of[p][rec_cfg(f)]);
    check_counters();
    drain_if_needed();
  end

  checks++;
  if (m_count[CNT_MALFORMED] == 0 || m_count[CNT_CUTOFF] == 0) begin
    fail("the group holds no malformed or no cut-off frame");
  end
  final_checks();
endtask

// ---------------------------------------------------------------------------
// stNum and sqNum rules on one subscription
// ---------------------------------------------------------------------------

task automatic test_seq();
  int last;
  tick_on = 1'b0;
  configure(5, GSUB_C_SEQ);
  for (int f = GSUB_G_SEQ; f < GSUB_G_STREAM; f++) begin
    // a discarded frame never counts, neither another one nor the copy
    send(1, GSUB_G_EVENTS + (f % 40), 5, 1'b0, -1, 14);
    wait_ports_idle();
    send(0, f, 5, 1'b1, -1, 10);
    send(1, f, 5, 1'b0, -1, 14);
    wait_ports_idle();
    compare_outputs(cycle);
    check_status(5);
  end

  // consecutive copies of one stream on both ports, ending in one cycle
  configure(7, GSUB_C_SEQ);
  for (int k = 0; k < 8; k += 2) begin
    send(0, GSUB_G_STREAM + k, 7, 1'b1, -1, 6, 2, 18, cycle + 4);
    send(1, GSUB_G_STREAM + k + 1, 7, 1'b1, -1, 6, 2, 18, cycle + 4);
    wait_ports_idle();
    compare_outputs(cycle);
    check_status(7);
  end

  // the status words read as one snapshot of the subscription
  begin
    logic [31:0] value;
    logic [31:0] old_data;
    logic [31:0] old_st;
    old_data = m_data[5];
    old_st   = m_st[5];
    rd(REG_SUB_STATUS + 16'(16 * 5), value);
    send(0, GSUB_G_EVENTS + 47, 5, 1'b1, -1, 4);
    wait_ports_idle();
    rd_check(REG_SUB_STATUS + 16'(16 * 5 + 4), old_data, "dataset snapshot");
    rd_check(REG_SUB_STATUS + 16'(16 * 5 + 8), old_st, "stNum snapshot");
    rd(REG_SUB_STATUS + 16'(16 * 6), value);
    rd_check(REG_SUB_STATUS + 16'(16 * 5 + 4), m_data[5], "dataset after another snapshot");
    rd_check(REG_SUB_STATUS + 16'(16 * 5 + 8), m_st[5], "stNum after another snapshot");
  end

  // a copy accepted on both ports (the host ring dropped the first) is a repeat
  last = GSUB_G_STREAM - 2;
  send(0, last, 5, 1'b1, -1, 3);
  send(1, last, 5, 1'b1, -1, 3);
  wait_ports_idle();
  compare_outputs(cycle);
  check_status(5);
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Time allowed to live: expiry, recovery, refresh, 128 in one slot
// ---------------------------------------------------------------------------

task automatic test_tal();
  longint start;
  longint dl;
  longint done_at;
  int     pending;

  tick_on     = 1'b1;
  tick_period = 100;
  stage(GSUB_C_SEQ);
  for (int s = 0; s < 4; s++) commit(s, GSUB_C_SEQ);

  // TAL 1, 2, 3 ms and 0 ms (taken as 1 ms)
  send(0, GSUB_G_TAL + 0, 0);
  send(1, GSUB_G_TAL + 1, 1);
  send(0, GSUB_G_TAL + 2, 2);
  send(1, GSUB_G_TAL + 3, 3);
  wait_ports_idle();
  start = m_now;

  // a frame at 500 us moves the 2 ms deadline of subscription 1 to 1.5 ms
  wait_us(start + 500);
  send(0, GSUB_G_TAL + 4, 1);
  wait_ports_idle();

  // recovery after the expiry of subscription 0
  wait_us(start + 1100);
  checks++;
  if (sub_quality[0] !== 3'b010) fail($sformatf("subscription 0 not expired: %b", sub_quality[0]));
  send(1, GSUB_G_TAL + 5, 0);
  wait_ports_idle();
  compare_outputs(cycle);
  wait_us(start + 3200);
  for (int s = 0; s < 4; s++) check_status(s);
  drain_events();

  // 128 subscriptions committed in one microsecond expire in one slot
  tick_on = 1'b0;
  repeat (10) @(posedge i_clk);
  for (int s = 4; s < SUB_N; s++) commit(s, GSUB_C_SEQ);
  for (int s = 0; s < SUB_N; s++) begin
    send(s % 2, GSUB_G_TAL + 0, s, 1'b1, -1, 4, 2, 18);
    wait_queue_below(s % 2, 2);
    drain_if_needed();
  end
  wait_ports_idle();
  drain_events();
  dl          = longint'(m_deadline[0]);
  tick_period = 575;
  tick_on     = 1'b1;
  wait_us(dl);
  done_at = last_tick;
  forever begin
    @(negedge i_clk);
    pending = 0;
    for (int s = 0; s < SUB_N; s++) if (!sub_quality[s][1]) pending++;
    if (pending == 0 || cycle > last_tick + tick_period) break;
  end
  checks++;
  if (pending != 0)
    fail($sformatf("%0d subscriptions not expired one tick after the deadline", pending));
  $display("MEASURE gsub_wheel_slot_128 %0d cycles (target %0d)", cycle - done_at, tick_period);
  if (cycle - done_at > tick_period) fail("slot of 128 subscriptions not visited within 1 us");
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Both ports at line rate, one GOOSE on both LANs
// ---------------------------------------------------------------------------

task automatic test_dual();
  tick_on     = 1'b1;
  tick_period = 575;
  stage(GSUB_C_SEQ);
  for (int k = 0; k < 16; k++) commit(16 + k, GSUB_C_SEQ);

  for (int copy = 0; copy < 8; copy++) begin
    for (int stream = 0; stream < 16; stream++) begin
      int f;
      int dup;
      f   = GSUB_G_STREAM + 8 * stream + copy;
      // streams with a PRP trailer are accepted once, others on both ports
      dup = (stream & 2) ? f : -1;
      send(0, f, 16 + stream, 1'b1, dup, 12);
      send(1, f, 16 + stream, 1'b1, dup, 12, -1, 0, 0, 1'b0, $urandom_range(8));
      wait_queue_below(0, 3);
      wait_queue_below(1, 3);
      drain_if_needed();
    end
  end
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Reconfiguration while frames flow
// ---------------------------------------------------------------------------

task automatic test_reconfig();
  int basic;
  basic       = GSUB_G_WALK;

  tick_on     = 1'b1;
  tick_period = 575;
  stage(GSUB_C_SEQ);
  for (int s = 40; s < 44; s++) commit(s, GSUB_C_SEQ);

  // subscription 43 carries traffic throughout
  for (int k = 0; k < 8; k++)
    send(k % 2, GSUB_G_STREAM + 24 + k, 43, 1'b1, -1, -1, -1, 0, 0, 1'b0, 2000);
  send(0, GSUB_G_STREAM + 0, 40);
  send(1, GSUB_G_STREAM + 8, 41);
  wait_queue_below(0, 1);
  wait_queue_below(1, 1);
  repeat (1200) @(posedge i_clk);

  // a commit while the walk of a frame of the same subscription is running
  stage(GSUB_C_BASIC);
  wait_ports_idle();
  send(0, GSUB_G_STREAM + 1, 40, 1'b1, -1, -1, -1, 0, 0, 1'b1);
  while (!(drv_busy[0] && drv_word[0] >= 10)) @(posedge i_clk);
  commit(40, GSUB_C_BASIC);
  wait_ports_idle();
  compare_outputs(cycle);
  check_status(40);

  // the next frame is walked with the new configuration
  send(0, basic + 2, 40);
  wait_ports_idle();
  compare_outputs(cycle);
  check_status(40);

  // a commit while the verdict of a frame is still awaited
  stage(GSUB_C_SEQ);
  send(1, GSUB_G_STREAM + 9, 41, 1'b1, -1, DD_LAT_MAX, -1, 0, 0, 1'b1);
  while (vq_at[1].size() == 0) @(posedge i_clk);
  while (cycle < eof_cycle[1] + 8) @(posedge i_clk);
  commit(41, GSUB_C_SEQ);
  wait_ports_idle();
  check_status(41);
  send(1, GSUB_G_STREAM + 10, 41);
  wait_ports_idle();
  check_status(41);

  // disabled while frames keep coming, then enabled again
  stage(GSUB_C_OFF);
  commit(42, GSUB_C_OFF);
  send(0, GSUB_G_POOL, 42);
  for (int f = GSUB_G_WALK; f < GSUB_G_SEQ; f++) begin
    if (rec_cfg(f) == GSUB_C_OFF) send(1, f, 42);
  end
  wait_ports_idle();
  check_status(42);
  stage(GSUB_C_SEQ);
  commit(42, GSUB_C_SEQ);
  send(0, GSUB_G_STREAM + 16, 42);

  // a commit after the frame has been committed resets what it set
  wait_ports_idle();
  commit(40, GSUB_C_SEQ);
  send(1, GSUB_G_STREAM + 3, 40);
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Change-event queue overflow and interrupt
// ---------------------------------------------------------------------------

task automatic test_evq();
  logic [31:0] value;

  tick_on = 1'b0;
  configure(60, GSUB_C_SEQ);
  drain_events();
  checks++;
  if (irq !== 1'b0) fail("interrupt with an empty queue");

  for (int k = 0; k < 40; k++) send(0, GSUB_G_EVENTS + k, 60, 1'b1, -1, 5);
  wait_ports_idle();
  rd_check(REG_EVQ_STATUS, 32'h0000_0120, "full queue with overflow");
  checks++;
  if (irq !== 1'b1) fail("no interrupt with a full queue");

  drain_events();
  rd_check(REG_EVQ_ENTRY0, 32'h0, "entry of an empty queue");
  rd_check(REG_EVQ_ENTRY1, 32'h0, "entry word 1 after an empty read");
  rd_check(REG_EVQ_ENTRY2, 32'h0, "entry word 2 after an empty read");
  rd_check(REG_EVQ_ENTRY3, 32'h0, "entry word 3 after an empty read");
  rd_check(REG_EVQ_STATUS, 32'h0000_0100, "empty queue with overflow");
  checks++;
  if (irq !== 1'b1) fail("overflow does not hold the interrupt");
  wr(REG_EVQ_STATUS, 32'h0000_003F);
  rd_check(REG_EVQ_STATUS, 32'h0000_0100, "count is read only");
  wr(REG_EVQ_STATUS, 32'h0000_0100);
  m_overflow = 1'b0;
  rd_check(REG_EVQ_STATUS, 32'h0, "overflow cleared");
  checks++;
  if (irq !== 1'b0) fail("interrupt after the queue was emptied and cleared");

  send(1, GSUB_G_EVENTS + 40, 60, 1'b1, -1, 5);
  send(1, GSUB_G_EVENTS + 41, 60, 1'b1, -1, 5);
  wait_ports_idle();
  checks++;
  if (irq !== 1'b1) fail("no interrupt with two entries");
  rd(REG_EVQ_STATUS, value);
  if (value[5:0] !== 6'd2) fail($sformatf("queue count %0d, expected 2", value[5:0]));
  final_checks();
  checks++;
  if (irq !== 1'b0) fail("interrupt after the queue was read empty");
endtask

// ---------------------------------------------------------------------------
// Core reset in mid-frame, then a frame and an access in the first cycle
// ---------------------------------------------------------------------------

task automatic test_reset();
  logic [31:0] value;

  tick_on     = 1'b1;
  tick_period = 575;
  stage(GSUB_C_SEQ);
  commit(0, GSUB_C_SEQ);
  commit(1, GSUB_C_SEQ);
  for (int k = 0; k < 3; k++) begin
    send(0, GSUB_G_STREAM + k, 0);
    send(1, GSUB_G_STREAM + 8 + k, 1);
  end
  wait_ports_idle();
  send(0, GSUB_G_STREAM + 3, 0);
  send(1, GSUB_G_STREAM + 11, 1);
  while (!(drv_busy[0] && drv_word[0] >= 8)) @(posedge i_clk);

  // reset for three cycles in the middle of both frames
  i_rst_n       <= 1'b0;
  cfg_req.valid <= 1'b0;
  repeat (3) @(posedge i_clk);
  drivers_reset();
  model_reset();
  send(0, GSUB_G_STREAM + 4, 3);
  send(1, GSUB_G_STREAM + 12, 5);
  drv_early = cycle + 1;
  @(posedge i_clk);
  i_rst_n <= 1'b1;

  // configuration from the first cycle, before the frame reaches its PDU;
  // staging holds its reset values, so only the words that differ are written
  wr(REG_STG_CONFIG, {18'b0, cfg_word(GSUB_C_SEQ, 0) [21:16], 7'b0, cfg_word(GSUB_C_SEQ, 0) [24]});
  for (int k = 0; k < 16; k++) begin
    if (cfg_word(GSUB_C_SEQ, 1 + k) != 0)
      wr(REG_STG_MEMBER + 16'(4 * k), cfg_word(GSUB_C_SEQ, 1 + k));
  end
  commit(3, GSUB_C_SEQ);
  wait_ports_idle();
  compare_outputs(cycle);
  check_status(3);
  check_status(0);
  rd(REG_NOW_US, value);
  checks++;
  if (value > 32'(m_now)) fail($sformatf("microsecond counter %0d after reset", value));
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Last byte to dataset bits
// ---------------------------------------------------------------------------

task automatic test_latency();
  longint at;
  longint eof_at;
  longint worst;
  int     f;

  tick_on = 1'b0;
  stage(GSUB_C_SEQ);
  commit(1, GSUB_C_SEQ);
  commit(2, GSUB_C_SEQ);
  worst = 0;

  // verdict at its latest, port A and port B alone
  for (int k = 0; k < 8; k++) begin
    int p;
    p = k % 2;
    f = GSUB_G_EVENTS + k;
    send(p, f, 1 + p, 1'b1, -1, DD_LAT_MAX);
    while (!drv_busy[p]) @(posedge i_clk);
    wait_change(1 + p, sub_data[1+p], sub_quality[1+p], at);
    eof_at = eof_cycle[p] + 1;
    checks++;
    if (at != eof_at + 1 + DD_LAT_MAX + 4) begin
      fail($sformatf(
           "dataset changed %0d cycles after the end word, expected %0d",
           at - eof_at,
           1 + DD_LAT_MAX + 4
           ));
    end
    if (at - eof_at > worst) worst = at - eof_at;
    wait_ports_idle();
  end

  // both ports ending in the same cycle: port B one cycle later
  for (int k = 8; k < 12; k++) begin
    longint at_b;
    f = GSUB_G_EVENTS + k;
    send(0, f, 1, 1'b1, -1, 6, 2, 18, cycle + 4);
    send(1, f, 2, 1'b1, -1, 6, 2, 18, cycle + 4);
    while (!drv_busy[0]) @(posedge i_clk);
    fork
      wait_change(1, sub_data[1], sub_quality[1], at);
      wait_change(2, sub_data[2], sub_quality[2], at_b);
    join
    eof_at = eof_cycle[0] + 1;
    checks++;
    if (eof_cycle[1] != eof_cycle[0] || at != eof_at + 1 + 6 + 4 || at_b != at + 1) begin
      fail($sformatf(
           "same-cycle commits at %0d and %0d after the end word", at - eof_at, at_b - eof_at));
    end
    wait_ports_idle();
  end

  $display("MEASURE gsub_eof_word_to_dataset_ns %.1f ns (target 150)", real'(worst) * CLK_NS);
  checks++;
  if (real'(worst) * CLK_NS > 150.0) fail("end word to dataset bits over 150 ns");
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Random traffic, refusals, duplicates and reconfiguration
// ---------------------------------------------------------------------------

task automatic test_random();
  int pool   [GSUB_CONFIG_N] [$];
  int cfgs   [            6];
  int rounds;

  cfgs = '{GSUB_C_BASIC, GSUB_C_NESTED, GSUB_C_FULL, GSUB_C_SEQ, GSUB_C_SPARSE, GSUB_C_ALTTAG};
  for (int f = 0; f < GSUB_FRAME_N; f++) pool[rec_cfg(f)].push_back(f);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 400;

  tick_on     = 1'b1;
  tick_period = 80;
  for (int k = 0; k < 24; k++) configure(64 + k, cfgs[k%6]);

  for (int n = 0; n < rounds; n++) begin
    int     s;
    int     f;
    int     p;
    longint est;
    p   = $urandom_range(1);
    s   = 64 + $urandom_range(23);
    est = (longint'(job_q[p].size()) + 2) * 900 / tick_period + 3;
    // keep commits and reconfigurations away from a deadline
    if (m_sched[s] && longint'(m_deadline[s]) >= m_now - 3
        && longint'(m_deadline[s]) <= m_now + est) begin
      repeat (20) @(posedge i_clk);
      continue;
    end
    if ($urandom_range(19) == 0 && inflight[s] == 0) begin
      int c;
      c = ($urandom_range(5) == 0) ? GSUB_C_OFF : cfgs[$urandom_range(5)];
      configure(s, c);
      continue;
    end
    f = pool[m_cfg[s]][$urandom_range(pool[m_cfg[s]].size()-1)];
    if ($urandom_range(4) == 0) begin
      send(0, f, s, 1'b1, 100000 + n);
      send(1, f, s, 1'b1, 100000 + n, -1, -1, 0, 0, 1'b0, $urandom_range(12));
    end else begin
      send(p, f, s, $urandom_range(6) != 0, -1, -1, -1, 0, 0, 1'b0, $urandom_range(300));
    end
    wait_queue_below(0, 2);
    wait_queue_below(1, 2);
    drain_if_needed();
  end
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Frame commits that meet the wheel's visit of their own slot
// ---------------------------------------------------------------------------

// first word of frame f so that its verdict arrives off cycles after a tick
function automatic longint race_start(int f, longint tick_at, int off, int dd_lat);
  return tick_at + off - 1 - dd_lat - longint'(frame_words(f) - 1) * 18;
endfunction

task automatic test_race();
  longint target;
  int     f;

  // ticks every 60 cycles keep the run short; one visit needs far fewer
  tick_on     = 1'b1;
  tick_period = 60;
  stage(GSUB_C_SEQ);
  for (int s = 9; s < 24; s++) commit(s, GSUB_C_SEQ);

  // a frame whose commit meets the deadline check that would expire it
  race_sub = 9;
  for (int off = -6; off <= 10; off++) begin
    send(0, GSUB_G_TAL + 8, 9, 1'b1, -1, 10, 2, 18);
    wait_ports_idle();
    wait_us(longint'(m_deadline[9]) - 12);
    @(posedge i_clk);
    target = tick_next + 11 * longint'(tick_period);
    f      = GSUB_G_TAL + 9;
    send(1, f, 9, 1'b1, -1, 10, 2, 18, race_start(f, target, off, 10));
    wait_ports_idle();
    repeat (tick_period) @(posedge i_clk);
    checks++;
    if (sub_quality[9][Q_VALID] !== 1'b1) begin
      fail($sformatf("offset %0d: subscription expired behind its own frame", off));
    end
    drain_events();
  end
  race_sub = -1;
  $display("deadline checks voided by a commit ahead of them: %0d", race_cancels);
  checks++;
  if (race_cancels == 0) fail("no deadline check met a commit of its subscription");

  // TAL of 32 ms lands in the slot that the wheel is visiting at the commit
  tick_period = 20;
  repeat (40) @(posedge i_clk);
  for (int k = 0; k < 14; k++) begin
    @(posedge i_clk);
    f      = GSUB_G_TAL + 6 + (k % 2);
    target = tick_next + longint'(tick_period) * 40;
    send(k % 2, f, 10 + k, 1'b1, -1, 10, 2, 18, race_start(f, target, k - 4, 10));
    wait_ports_idle();
  end
  wait_us(m_now + 32010);
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Status snapshots taken at every cycle around a frame commit
// ---------------------------------------------------------------------------

// A snapshot shows the subscription either before the commit or after it,
// never the state-known flag of one with the quality or numbers of the other.
task automatic test_snapshot();
  logic [31:0] w        [4];
  logic [15:0] base;
  int          f;
  int          before_n;
  int          after_n;

  tick_on  = 1'b0;
  base     = REG_SUB_STATUS + 16'(16 * 3);
  before_n = 0;
  after_n  = 0;
  stage(GSUB_C_SEQ);

  for (int d = 0; d < 48; d++) begin
    bit is_before;
    bit is_after;

    // each round starts from a cleared state, so the frame is a first frame
    commit(3, GSUB_C_SEQ);
    f = GSUB_G_EVENTS + (d % 40);
    send(0, f, 3, 1'b1, -1, 8, 2, 18);
    while (vq_at[0].size() == 0) @(posedge i_clk);
    while (cycle < eof_cycle[0] + d) @(posedge i_clk);
    rd(base, w[0]);
    for (int k = 1; k < 4; k++) rd(base + 16'(4 * k), w[k]);
    wait_ports_idle();

    is_before = (w[0][5:0] == 6'b0) && (w[1] == '0) && (w[2] == '0) && (w[3] == '0);
    is_after  = (w[0][2:0] === m_quality[3]) && (w[0][4] === m_known[3])
                && (w[0][5] === m_sched[3]) && (w[1] === m_data[3])
                && (w[2] === m_st[3]) && (w[3] === m_sq[3]);
    checks++;
    if (is_before) before_n++;
    if (is_after) after_n++;
    if (!is_before && !is_after) begin
      fail($sformatf(
           "offset %0d: snapshot %h %h %h %h is neither the state before nor after the commit",
           d,
           w[0],
           w[1],
           w[2],
           w[3]
           ));
    end
    drain_if_needed();
  end

  // the sweep must have seen both sides of the commit
  checks++;
  if (before_n == 0 || after_n == 0) begin
    fail($sformatf("sweep saw %0d snapshots before and %0d after", before_n, after_n));
  end
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Back-to-back words: frame starts lost to a full buffer
// ---------------------------------------------------------------------------

// Each round sends a long frame whose last words come back to back, which
// fills the input buffer, and in the cycle after its end word a full-size
// frame whose start finds the buffer full. The buffer is full at the end word
// only for a few tail lengths, because a longer tail overruns the frame itself
// and the buffer drains before its end word, so the rounds sweep the length.
// The second frame's words come every fifth cycle, so the walker has finished
// the first frame when the second one ends and the unit keeps one pending
// frame per port. The verdicts refuse every frame of the bursts, so only lost
// starts are counted.
task automatic test_burst();
  int     fill;
  int     good;
  longint t0;
  fill = -1;
  good = -1;
  for (int f = 0; f < GSUB_FRAME_N; f++) begin
    if (rec_cfg(f) == GSUB_C_SPARSE && rec_len(f) > 8 * INBUF_N + 256 && fill < 0) fill = f;
    if (rec_cfg(f) == GSUB_C_BASIC && good < 0 && rec_outcome(f) == 0 && rec_sub_valid(f)) good = f;
  end
  if (fill < 0 || good < 0) begin
    fail("no long frame of the sparse configuration or no good frame of the basic one");
    return;
  end

  configure(3, GSUB_C_BASIC);
  configure(4, GSUB_C_SPARSE);
  send(0, good, 3);
  wait_ports_idle();

  // both ports start together, so they may also lose their starts in one cycle
  for (int tail = INBUF_N; tail <= INBUF_N + 24; tail++) begin
    t0 = cycle + 200;
    for (int p = 0; p < PORT_N; p++) begin
      send(p, fill, 4, 1'b0, -1, 1, 0, 0, t0, 1'b0, 0, 1, tail);
      send(p, good, 3, 1'b0, -1, 1, 0, 5);
    end
    wait_ports_idle();
  end
  checks++;
  if (m_count[CNT_START_LOST] == 0) fail("the bursts lost no frame start");
  $display("frame starts lost: %0d", m_count[CNT_START_LOST]);
  check_counters();

  // a write clears the count, and frames at the port's rate are walked again
  wr(REG_CNT_BASE + 16'(4 * CNT_START_LOST), 32'd0);
  m_count[CNT_START_LOST] = 0;
  rd_check(REG_CNT_BASE + 16'(4 * CNT_START_LOST), 32'd0, "CNT_START_LOST after its clear");
  send(1, good, 3);
  final_checks();
endtask

// ---------------------------------------------------------------------------
// Walk results behind later frame ends
// ---------------------------------------------------------------------------

// Each round sends a good frame whose last 24 words come back to back, so
// its walk ends about 100 cycles after its end word, and then two short frames
// whose ends follow every 32 cycles, the closest the port allows. Both later
// frame ends and their verdicts arrive before the walk result of the first
// frame, which must still be committed with its own verdict and time stamp.
// Port A feeds subscription 3 and port B subscription 5, so the order of
// commits of the two ports does not matter.
task automatic test_lag();
  int goods [$];
  int shorts[$];
  int sub_of[PORT_N];
  for (int f = 0; f < GSUB_FRAME_N; f++) begin
    if (rec_cfg(f) != GSUB_C_BASIC) continue;
    if (rec_outcome(f) == 0 && rec_sub_valid(f) && rec_len(f) <= 146) goods.push_back(f);
    if (rec_len(f) < 64) shorts.push_back(f);
  end
  if (goods.size() == 0 || shorts.size() == 0) begin
    fail("no good frame or no short frame of the basic configuration");
    return;
  end

  sub_of[0] = 3;
  sub_of[1] = 5;
  configure(3, GSUB_C_BASIC);
  configure(5, GSUB_C_BASIC);
  for (int round = 0; round < 16; round++) begin
    int good;
    int first;
    int second;
    good   = goods[round%goods.size()];
    first  = shorts[round%shorts.size()];
    second = shorts[(round+1)%shorts.size()];
    for (int p = 0; p < PORT_N; p++) begin
      send(p, good, sub_of[p], 1'b1, -1, -1, -1, 0, 0, 1'b0, 0, 33 - frame_words(first), 24);
      send(p, first, sub_of[p], 1'b1, -1, -1, -1, 1, 0, 1'b0, 0, 33 - frame_words(second));
      send(p, second, sub_of[p], 1'b1, -1, -1, -1, 1);
    end
    wait_ports_idle();
  end
  final_checks();
endtask
