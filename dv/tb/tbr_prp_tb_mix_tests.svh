// =============================================================================
// tbr_prp_tb_mix_tests.svh : every path of the block at once
// =============================================================================

// ===========================================================================
// Traffic of each path
// ===========================================================================

localparam int MIX_SUBS = 8;
localparam int MIX_TRIP_PUBS = 8;
localparam int MIX_SOFT_PUBS = 4;

int mix_rx_frames;
int mix_host_frames;
int mix_events;
int mix_steps;
int mix_rates;
int mix_reads;
longint mix_wire_bytes[2];
realtime mix_rx_end;

longint mix_tx_stalls;
longint mix_rx_stalls;

// cycles in which a stream beat waited for tready
always @(posedge core_clk) begin
  if (host_tx_if.tvalid === 1'b1 && host_tx_if.tready !== 1'b1) mix_tx_stalls++;
  if (host_rx_if.tvalid === 1'b1 && host_rx_if.tready !== 1'b1) mix_rx_stalls++;
end

// byte times each receive port was busy, preamble and gap included
always @(negedge rx_clk_a) if (rx_a_if.rx_dv === 1'b1) mix_wire_bytes[0]++;
always @(negedge rx_clk_b) if (rx_b_if.rx_dv === 1'b1) mix_wire_bytes[1]++;

// both LANs near line rate: PRP pairs with skew, subscribed GOOSE pairs,
// frames on one port and errors
task automatic mix_receive(int frames);
  logic [15:0] seq       [32];
  logic [31:0] sub_stnum [MIX_SUBS];
  logic [31:0] sub_sqnum [MIX_SUBS];
  logic [15:0] sub_seq;
  int          ordinal;
  foreach (seq[index]) seq[index] = 16'(rng.range(0, 65535));
  foreach (sub_stnum[index]) begin
    sub_stnum[index] = 32'(rng.range(1, 1000));
    sub_sqnum[index] = 0;
  end
  sub_seq = 16'h6000;
  ordinal = 0;
  while (mix_rx_frames < frames) begin
    int          node;
    int          kind;
    gmii_rx_item item_a;
    gmii_rx_item item_b;
    node = rng.range(0, 31);
    kind = rng.range(0, 11);
    if (kind <= 4) begin
      bytes_t  frame;
      realtime start;
      real     skew;
      frame  = random_frame(node, seq[node], 0, 0);
      start  = $realtime + 5.0;
      skew   = rng.chance(60) ? real'(rng.range(-40, 40)) : real'(rng.range(-6000, 6000));
      item_a = make_item(append_fcs(add_rct(strip(frame, 4), seq[node], 4'hA)), "pair", 7);
      item_b = make_item(append_fcs(add_rct(strip(frame, 4), seq[node], 4'hB)), "pair", 7);
      item_a.not_before = skew < 0 ? start - skew : start;
      item_b.not_before = skew < 0 ? start : start + skew;
      rx_driver[0].push(item_a);
      rx_driver[1].push(item_b);
      seq[node] += 16'(rng.chance(90) ? 1 : rng.range(2, 60));
      mix_rx_frames += 2;
    end else if (kind <= 7) begin
      // a subscribed frame: next copy, new state or a jump
      int sub;
      sub = rng.range(0, MIX_SUBS - 1);
      if (rng.chance(25)) begin
        sub_stnum[sub]++;
        sub_sqnum[sub] = 0;
      end else if (rng.chance(5)) begin
        sub_sqnum[sub] += 32'(rng.range(2, 9));
      end else begin
        sub_sqnum[sub]++;
      end
      sub_pair(sub, sub_stnum[sub], sub_sqnum[sub], 11'(sub_stnum[sub] * 7), sub_seq++,
               rng.chance(70) ? real'(rng.range(-50, 50)) : real'(rng.range(-3000, 3000)), item_a,
               item_b, rng.chance(20) ? rng.range(0, 600) : 0);
      mix_rx_frames += 2;
    end else if (kind <= 9) begin
      int port;
      port = rng.range(0, 1);
      rx_driver[port].push(make_item(random_frame(node, seq[node], port, kind == 8), "single", 7));
      if (kind == 8) seq[node]++;
      mix_rx_frames++;
    end else begin
      int     port;
      bytes_t frame;
      port   = rng.range(0, 1);
      frame  = random_frame(node, 16'(ordinal++), port, 0);
      item_a = make_item(frame, "error");
      if (rng.chance(50)) begin
        int flip;
        flip = rng.range(14, frame.size() - 1);
        item_a.data[flip] ^= 8'h10;
      end else begin
        item_a.er_at = rng.range(0, frame.size() - 1);
      end
      rx_driver[port].push(item_a);
      mix_rx_frames++;
    end
    while (rx_driver[0].pending.size() > 2 || rx_driver[1].pending.size() > 2) begin
      @(posedge core_clk);
    end
  end
  mix_rx_end = $realtime;
  wait_rx_idle(5.0e6);
endtask

// host frames in both directions with gaps on the transmit stream
task automatic mix_transmit(int frames);
  for (int index = 0; index < frames; index++) begin
    int         size;
    logic [1:0] lans;
    size = rng.chance(30) ? rng.range(900, 1500) : rng.range(60, 400);
    lans = 2'(rng.range(1, 3));
    host_send(ethernet(HOST_MAC, node_mac(800 + index % 16), 16'h88B5, size - 14, 8'(index)), lans,
              rng.chance(20));

    // publications take numbers from the same counter, so only the equality
    // of the two copies' numbers is known
    if (lans[0]) tx_check.host_queue_a[$].seq = -1;
    if (lans[1]) tx_check.host_queue_b[$].seq = -1;
    mix_host_frames++;
    while (host_source.pending.size() > 1) @(posedge core_clk);
    wait_ns(real'(rng.range(0, 8000)));
  end
endtask

// Trips, software events, steps, rate changes and register reads, one at a
// time. Each publication gets one event, so no copy of an old state can be
// on the wire when a new state starts.
task automatic mix_control(realtime end_time);
  int trip_order[MIX_TRIP_PUBS];
  int soft_order[MIX_SOFT_PUBS];
  int trips_done;
  int soft_done;
  foreach (trip_order[index]) trip_order[index] = index;
  foreach (soft_order[index]) soft_order[index] = MIX_TRIP_PUBS + index;
  trips_done = 0;
  soft_done  = 0;
  while ($realtime < end_time) begin
    int action;
    wait_ns(real'(rng.range(5000, 30000)) + rng.uniform() * 8.0);
    action = rng.range(0, 9);
    if (action <= 1 && trips_done < MIX_TRIP_PUBS) begin
      trip_pulse(trip_order[trips_done++], real'(rng.range(20, 300)));
      mix_events++;
    end else if (action == 2 && soft_done < MIX_SOFT_PUBS) begin
      int pub;
      pub = soft_order[soft_done++];
      tx_check.new_state(pub, $realtime);
      tx_check.pubs[pub].timed   = 0;
      tx_check.pubs[pub].t_known = 0;
      reg_write("PUB.EVENT", pub);
      mix_events++;
    end else if (action <= 4) begin
      int step;
      step = rng.chance(50) ? rng.range(-2000, 2000) : rng.range(-999_999_999, 999_999_999);
      clk_step(step);
      mix_steps++;
    end else if (action == 5) begin
      clk_rate(8'd1, 32'hBD37_A6F5 + 32'(rng.range(-750_000, 750_000)));
      mix_rates++;
    end else begin
      mix_register_reads();
    end
    wait_ns(3000.0);
  end
  // the rest of the events, so that every publication runs
  while (trips_done < MIX_TRIP_PUBS) begin
    trip_pulse(trip_order[trips_done++], 50.0);
    mix_events++;
    wait_ns(3000.0);
  end
endtask

// reads whose values the model knows at any time
task automatic mix_register_reads();
  logic   [31:0] value;
  logic   [31:0] pattern;
  logic   [31:0] fraction;
  logic   [31:0] nanoseconds;
  logic   [31:0] seconds;
  logic   [31:0] mono_low;
  logic   [31:0] mono_high;
  longint        offset;
  reg_expect("ID", 32'h5442_5250);
  reg_expect("SUB.GSUB_INFO", 32'h0020_2080);
  pattern = rng.next32();
  reg_write("SCRATCH", pattern);
  reg_expect("SCRATCH", pattern);

  // one snapshot of both clocks: their difference is the model's offset
  reg_read("CLK.PTP_FRAC", fraction);
  reg_read("CLK.PTP_NS", nanoseconds);
  reg_read("CLK.PTP_SEC_LO", seconds);
  reg_read("CLK.MONO_NS_LO", mono_low);
  reg_read("CLK.MONO_NS_HI", mono_high);
  offset = longint'(seconds) * 64'd1_000_000_000 + longint'(nanoseconds[29:0])
      - longint'({mono_high[15:0], mono_low});
  check(offset == model.clock.ptp_offset_ns, $sformatf(
        "PTP minus monotonic time %0d ns, model %0d", offset, model.clock.ptp_offset_ns));

  // the microsecond counter of supervision against the model's time
  reg_read("SUB.GSUB_NOW_US", value);
  check(longint'(value) <= model.supervision.now_us($realtime) + 1
        && longint'(value) + 2 >= model.supervision.now_us($realtime), $sformatf(
        "GSUB_NOW_US %0d, model %0d", value, model.supervision.now_us($realtime)));
  mix_reads++;
endtask

// ===========================================================================
// The test
// ===========================================================================

// A template case with its own APPID, so that every publication can be told
// apart on the wire. It is stored under a new name with the same offsets.
function automatic string mix_template(int pub, string base);
  string  name;
  bytes_t data;
  int     offset;
  string  keys[4] = '{"off_sqnum", "off_stnum", "off_t", "off_tal"};
  name   = $sformatf("mix_%0d", pub);
  data   = cases_tx.get(base);
  offset = (get16(data, 12) == 16'h8100) ? 16 : 12;
  put16(data, offset + 2, 16'h5000 + 16'(pub));
  cases_tx.frames[name] = data;
  foreach (keys[index]) begin
    cases_tx.meta[{name, ".", keys[index]}] = cases_tx.get_meta(base, keys[index]);
  end
  return name;
endfunction

task automatic test_mix_random();
  string   templates[4] = '{"tpl_small", "tpl_tagged", "tpl_medium", "tpl_large"};
  realtime end_time;
  realtime start;
  longint  bytes_at_start[2];
  real     load           [2];
  int      rx_target;
  int      tx_target;

  // express class for one destination, classes on VLANs, subscriptions
  cls_write_entry(CLS_TABLE_CLASS, 0, {EXPRESS_MAC, 64'h0}, {48'hFFFF_FFFF_FFFF, 64'h0}, 1, 1, 1,
                  3'd6);
  cls_write_entry(CLS_TABLE_CLASS, 5, {48'h0, 1'b1, 12'd3, 3'h0, 48'h0}, {48'h0, 1'b1, 12'hFFF,
                                                                         3'h0, 48'h0}, 1, 1, 0, 3'd2);
  for (int sub = 0; sub < MIX_SUBS; sub++) sub_config_base(sub);

  // publications: one per trip input and four started by software
  lans_up();
  set_ptp_time(32'h6000_0000 + rng.next32() % 1000, 30'(rng.range(0, 999_999_999)));
  for (int pub = 0; pub < MIX_TRIP_PUBS + MIX_SOFT_PUBS; pub++) begin
    pub_setup(pub, mix_template(pub, templates[pub%4]), 2'(rng.range(1, 3)), 64'(rng.range(20, 60)) * 1000,
              64'd320_000, rng.range(2, 4), pub % 8, pub < MIX_TRIP_PUBS);
  end

  // under traffic a copy may wait for the frame on the wire and the gap
  tx_check.trip_limit_ns  = 400.0 + 8.0 * (1538 + 12);
  tx_check.copy_limit_ns  = 16.0 + 8.0 * (1538 + 12);
  host_sink.ready_percent = rng.range(30, 95);
  host_source.gap_percent = rng.range(10, 60);
  reg_write("IRQ_ENABLE", 32'h0000_0004);

  rx_target = 900;
  tx_target = 120;
  end_time  = $realtime + 1.5e6;
  start     = $realtime;
  bytes_at_start[0] = mix_wire_bytes[0];
  bytes_at_start[1] = mix_wire_bytes[1];
  fork
    mix_receive(rx_target);
    mix_transmit(tx_target);
    mix_control(end_time);
  join
  for (int port = 0; port < 2; port++) begin
    load[port] = real'(mix_wire_bytes[port] - bytes_at_start[port]) * 8.0 / (mix_rx_end - start);
  end
  drain();
  wait_tx_idle();

  // every output against the model
  check_all_subs(1);
  check_sub_events();
  if (model.supervision.overflow) clear_event_overflow();
  check_sub_counters();
  begin
    longint stepped;
    stepped = model.clock.ptp_offset_ns;
    sync_ptp_offset();
    check(model.clock.ptp_offset_ns == stepped, $sformatf(
          "PTP offset %0d ns at the end, model %0d", model.clock.ptp_offset_ns, stepped));
  end
  check(tx_check.pubs[0].stnum > 0 && tx_check.first_copies >= MIX_TRIP_PUBS,
        "stimulus: publications did not run");

  // stop the publications and let the last copy leave, to avoid an SFD
  // launched during the counter reads
  for (int pub = 0; pub < MIX_TRIP_PUBS + MIX_SOFT_PUBS; pub++) reg_write("PUB.DISABLE", pub);
  wait_ns(2.0 * 8.0 * (1538 + 12));
  check_tx_counters(mix_host_frames, 0);
  check_sub_irq("at the end");
  $display("MEASURE mix_rx_load_percent %0.1f %0.1f (preamble and data, gaps excluded)",
           100.0 * load[0], 100.0 * load[1]);
  check(load[0] > 0.6 && load[1] > 0.6, "stimulus: the receive ports were not near line rate");
  $display("backpressure: host transmit stream %0d cycles, host receive stream %0d cycles",
           mix_tx_stalls, mix_rx_stalls);
  check(mix_tx_stalls > 0 && mix_rx_stalls > 0,
        "stimulus: a host stream never waited for tready");
  $display(
      "mix: rx frames %0d, host tx frames %0d, events %0d, steps %0d, rate changes %0d, reads %0d, sub commits %0d, pub frames %0d %0d",
      mix_rx_frames, mix_host_frames, mix_events, mix_steps, mix_rates, mix_reads,
      model.supervision.commits, tx_check.pub_frames[0], tx_check.pub_frames[1]);
  $display("MEASURE mix_rx_stamp_error_ns %0.3f ns (target 4)", scoreboard.worst_stamp_error_ns);
endtask
