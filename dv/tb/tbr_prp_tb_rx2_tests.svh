// =============================================================================
// tbr_prp_tb_rx2_tests.svh : PRP tag rule, reboot skews and stepped time
// =============================================================================

// ===========================================================================
// A pair late on both LANs
// ===========================================================================

// Both copies of RCT 1,000 come 100 frames late while the node is live. The
// first is delivered again as a frame behind the window, the second is its
// duplicate, and the window stays at 1,100, so LAN B's late copy of 1,100 and
// the frames after it reach the host once.
task automatic test_rx_dd_late_pair();
  logic [63:0] key;
  node_stream(700, 1000, 100, 0);
  void'(rx_driver[0].queue_frame(prp_frame(700, 16'd1100, 0, 64), 7, 40, "A 1100"));
  wait_rx_idle();
  void'(rx_driver[0].queue_frame(prp_frame(700, 16'd1000, 0, 64), 7, 40, "late A 1000"));
  wait_rx_idle();
  void'(rx_driver[1].queue_frame(prp_frame(700, 16'd1000, 1, 64), 7, 40, "late B 1000"));
  wait_rx_idle();
  void'(rx_driver[1].queue_frame(prp_frame(700, 16'd1100, 1, 64), 7, 40, "B 1100"));
  wait_rx_idle();
  node_stream(700, 1101, 4, 0);
  drain();

  key = {node_mac(700), 16'd1000};
  check(scoreboard.prp_delivered.exists(key) && scoreboard.prp_delivered[key] == 2,
        "RCT 1000: delivered once in time and once behind the window");
  for (int seq = 1100; seq <= 1104; seq++) begin
    key = {node_mac(700), 16'(seq)};
    check(scoreboard.prp_delivered.exists(key) && scoreboard.prp_delivered[key] == 1, $sformatf(
          "RCT %0d reached the host %0d times", seq,
          scoreboard.prp_delivered.exists(key) ? scoreboard.prp_delivered[key] : 0));
  end
endtask

// ===========================================================================
// PRP trailer against the VLAN tag
// ===========================================================================

// sends one case frame on both LANs, the port B copy with LanId B
task automatic send_case_both(bytes_t frame, string tag);
  gmii_rx_item item_a;
  gmii_rx_item item_b;
  logic [15:0] seq;
  seq    = get16(frame, frame.size() - 10);
  item_a = make_item(frame, tag);
  item_b = make_item(retag(frame, seq, 4'hB), tag);
  rx_driver[0].push(item_a);
  rx_driver[1].push(item_b);
  wait_item_done(item_a);
  wait_item_done(item_b);
endtask

task automatic test_rx_vlan_rule();
  frame_library vlan_cases;
  string        shapes[6] = '{
      "vlan_tagged_min",
      "vlan_plain_min",
      "vlan_tagged_mid",
      "vlan_plain_mid",
      "vlan_tagged_max",
      "vlan_plain_max"
  };
  logic   [15:0] seq;
  logic   [ 3:0] lan_id;
  logic   [31:0] value;
  longint        host_prp;

  vlan_cases = new();
  vlan_cases.load("dv/tests/cases/rx_vlan_frames.hex");
  foreach (shapes[index]) begin
    check(fcs_ok(vlan_cases.get({shapes[index], "_wrong"})) && fcs_ok(
          vlan_cases.get({shapes[index], "_right"})), $sformatf(
          "case %s: testbench CRC differs from the generator's FCS", shapes[index]));
    check(!model.is_prp(vlan_cases.get({shapes[index], "_wrong"}), seq, lan_id), $sformatf(
          "model takes %s_wrong as PRP", shapes[index]));
    check(model.is_prp(vlan_cases.get({shapes[index], "_right"}), seq, lan_id), $sformatf(
          "model refuses %s_right", shapes[index]));
  end

  // the other rule's LSDUsize: non-PRP frames that touch no node entry, so
  // both copies reach the host with their trailer and no counter moves
  foreach (shapes[index]) send_case_both(vlan_cases.get({shapes[index], "_wrong"}), "wrong rule");
  drain();
  check(model.counted("HOST_NON_PRP", 0) == 6 && model.counted("HOST_NON_PRP", 1) == 6,
        "stimulus: the wrong-rule frames were not all non-PRP in the model");
  reg_expect("DD.NODE_NEW", 0);
  reg_expect("DD.DUPLICATE", 0);
  reg_expect("DD.STASH_USED", 0);
  reg_read("HOST_PRP_A", value);
  host_prp = value;
  reg_read("HOST_PRP_B", value);
  host_prp += value;
  check(host_prp == 0, $sformatf("%0d wrong-rule frames counted as PRP by the host path", host_prp));

  // the same source and sequence numbers with their own rule: every node is
  // new, and each pair reaches the host once
  foreach (shapes[index]) send_case_both(vlan_cases.get({shapes[index], "_right"}), "own rule");
  drain();
  check(model.counted("NODE_NEW", -1) == 6, "stimulus: the model did not allocate six nodes");
  foreach (shapes[index]) begin
    bytes_t      frame;
    logic [63:0] key;
    frame = vlan_cases.get({shapes[index], "_right"});
    key   = {get48(frame, 6), get16(frame, frame.size() - 10)};
    check(scoreboard.prp_delivered.exists(key) && scoreboard.prp_delivered[key] == 1, $sformatf(
          "%s_right: %0d PRP copies reached the host, expected 1", shapes[index],
          scoreboard.prp_delivered.exists(key) ? scoreboard.prp_delivered[key] : 0));
  end
  check_counters();
endtask

// ===========================================================================
// A node rebooting with its LANs skewed by up to the sequence window
// ===========================================================================

// one GOOSE frame of a reboot node: its own source, APPID and RCT number
function automatic bytes_t reboot_frame(int scenario, logic [31:0] stnum, logic [31:0] sqnum,
                                        logic [15:0] seq, int port);
  bytes_t frame;
  frame = strip(goose_frame("sub_base", stnum, sqnum, 2000, 11'h0), 4);
  put48(frame, 6, node_mac(600 + scenario));
  put16(frame, 14, 16'h3000 + 16'(scenario));
  return append_fcs(add_rct(frame, seq, lan_of(port)));
endfunction

// A run of frames on both LANs on a fixed schedule. Frame k carries RCT
// number first + k and sqNum k. The lagging LAN sends frame k half a frame
// after the leading LAN starts frame k + lag, so every copy of the lagging
// LAN ends between two frames of the leading one.
task automatic reboot_stream(int scenario, int lead, int lag, logic [15:0] first,
                             logic [31:0] stnum, int count);
  real     period;
  realtime start;
  period = 8.0 * real'(8 + reboot_frame(scenario, stnum, 0, first, 0).size() + 12 + 4);
  start  = $realtime + 100.0;
  for (int index = 0; index < count; index++) begin
    gmii_rx_item item;
    item            = make_item(reboot_frame(scenario, stnum, 32'(index), first + 16'(index), lead),
                                "lead");
    item.not_before = start + period * real'(index);
    rx_driver[lead].push(item);
    item            = make_item(reboot_frame(
        scenario, stnum, 32'(index), first + 16'(index), 1 - lead), "lag");
    item.not_before = start + period * (real'(index + lag) + (lag > 0 ? 0.5 : 0.0));
    rx_driver[1-lead].push(item);
    while (rx_driver[0].pending.size() > 4 || rx_driver[1].pending.size() > 4) begin
      @(posedge core_clk);
    end
  end
  wait_rx_idle();
endtask

task automatic test_rx_reboot_skew();
  int             skews    [4] = '{15, 16, 40, 63};
  logic    [15:0] position [32];
  logic    [31:0] value;
  longint unsigned out_of_seq_before;

  foreach (position[index]) position[index] = '0;
  check_counters_at_end = 1;

  for (int scenario = 0; scenario < 8; scenario++) begin
    int lag;
    int lead;
    int count;
    lag   = skews[scenario/2];
    lead  = scenario % 2;
    count = lag + 40;

    // one subscription per scenario, no members
    sub_setup(20 + scenario, {48'h01_0C_CD_01_20_01, 16'h0, 16'h0, 16'h3000 + 16'(scenario), 16'h0
              }, {48'hFFFF_FFFF_FFFF, 16'h0, 16'h0, 16'hFFFF, 16'h0}, 0, position);

    // the node runs at RCT 5,000 with both LANs in step
    reboot_stream(scenario, lead, 0, 16'd5000, 32'd10, 24);
    drain();

    // it reboots with the numbers restarting at 0, stNum 1 and sqNum 0
    out_of_seq_before = model.supervision.counted("CNT_OUT_OF_SEQ");
    reboot_stream(scenario, lead, lag, 16'd0, 32'd1, count);
    drain();
    $display("reboot skew %0d frames, LAN %s leading", lag, lead == 0 ? "A" : "B");

    // once-only delivery, from what the host and supervision saw
    for (int index = 0; index < count; index++) begin
      logic [63:0] key;
      key = {node_mac(600 + scenario), 16'(index)};
      check(scoreboard.prp_delivered.exists(key) && scoreboard.prp_delivered[key] == 1, $sformatf(
            "skew %0d lead %0d: RCT %0d reached the host %0d times", lag, lead, index,
            scoreboard.prp_delivered.exists(key) ? scoreboard.prp_delivered[key] : 0));
    end
    check(model.supervision.counted("CNT_OUT_OF_SEQ") - out_of_seq_before == 1, $sformatf(
          "skew %0d lead %0d: model delivers %0d frames out of sequence to supervision, 1 expected",
          lag, lead, model.supervision.counted("CNT_OUT_OF_SEQ") - out_of_seq_before));
    reg_read("SUB.CNT_OUT_OF_SEQ", value);
    check(value == model.supervision.counted("CNT_OUT_OF_SEQ"), $sformatf(
          "skew %0d lead %0d: CNT_OUT_OF_SEQ %0d, model %0d", lag, lead, value,
          model.supervision.counted("CNT_OUT_OF_SEQ")));
    check(sub_quality[20+scenario] == model.supervision.subs[20+scenario].quality, $sformatf(
          "skew %0d lead %0d: quality %0d, model %0d", lag, lead, sub_quality[20+scenario],
          model.supervision.subs[20+scenario].quality));
    check_counters();
    check_sub_events();
  end
  check_sub_counters();
endtask

// ===========================================================================
// Ingress stamps across rate changes and steps of PTP time
// ===========================================================================

// A new rate. The change applies in the acknowledge cycle, which lies in the
// write's window; the error of taking its middle is the window times the
// rate difference, a few femtoseconds here.
task automatic clk_rate(logic [7:0] nanoseconds, logic [31:0] fraction);
  realtime from;
  real     rate;
  reg_write("CLK.RATE_FRAC", fraction);
  from = $realtime;
  reg_write("CLK.RATE_NS", {24'h0, nanoseconds});
  rate = real'(nanoseconds) + real'(fraction) / 4294967296.0;
  model.clock.rate_change((from + $realtime) / 2.0, rate);
endtask

task automatic clk_step(int step_ns);
  realtime from;
  from = $realtime;
  reg_write("CLK.STEP_NS", step_ns);
  model.clock.ptp_step(from, $realtime, step_ns);
endtask

// plain frames on both ports, a few of them per call, at random moments
task automatic stamp_burst(int count, int ordinal);
  for (int index = 0; index < count; index++) begin
    gmii_rx_item item_a;
    gmii_rx_item item_b;
    item_a = make_item(plain_frame(92, ordinal + index, rng.range(64, 200)), "step", rng.range(1, 9));
    item_b = make_item(plain_frame(93, ordinal + index, rng.range(64, 200)), "step", rng.range(1, 9));
    item_a.ifg = rng.range(12, 40);
    item_b.ifg = rng.range(12, 40);
    rx_driver[0].push(item_a);
    rx_driver[1].push(item_b);
  end
endtask

task automatic test_rx_time_steps();
  logic [31:0] rates[4] = '{32'hBD37_A6F5 + 32'd750_000, 32'hBD37_A6F5 - 32'd750_000,
                            32'hBD37_A6F5 + 32'd75_000, 32'hBD37_A6F5};
  int          steps[6] = '{999_999_999, -999_999_999, 1, -1, 123_456_789, -5_000};
  int          ordinal;

  scoreboard.stamp_tolerance_ns = 4.0;
  set_ptp_time(32'h0000_1000, 30'd999_999_000);
  ordinal = 0;

  // rate changes of about ±100 ppm with frames flowing
  foreach (rates[index]) begin
    stamp_burst(20, ordinal);
    ordinal += 20;
    wait_ns(rng.uniform() * 3000.0);
    clk_rate(8'd1, rates[index]);
    wait_rx_idle();
    stamp_burst(10, ordinal);
    ordinal += 10;
    drain();
  end

  // steps of PTP time, forward and back, across second boundaries, with
  // frames on the wire while each step is applied
  foreach (steps[index]) begin
    stamp_burst(20, ordinal);
    ordinal += 20;
    wait_ns(rng.uniform() * 3000.0);
    clk_step(steps[index]);
    wait_rx_idle();
    drain();
  end

  // the offset after all of them, from a snapshot, against the model's
  begin
    longint stepped;
    stepped = model.clock.ptp_offset_ns;
    sync_ptp_offset();
    check(model.clock.ptp_offset_ns == stepped, $sformatf(
          "PTP offset %0d ns after the steps, model %0d", model.clock.ptp_offset_ns, stepped));
  end
  $display("MEASURE rx_stamp_step_error_ns %0.3f ns (target 4)", scoreboard.worst_stamp_error_ns);
  check(scoreboard.stamps_checked >= 2 * ordinal, "stimulus: too few stamps compared");
endtask

// ===========================================================================
// Both host rings filled to the last word with the host stalled
// ===========================================================================

localparam int RING_FULL_HEADROOM = 3001;
localparam int RING_FRAME_WORDS_MIN = 16;
localparam int RING_FRAME_WORDS_MAX = 384;

int ring_ordinal[2];

// Sends one frame whose end word brings the model's fill of its ring to
// 'end_fill', and returns once the model has taken its end.
task automatic ring_send(int port, int end_fill, bit express, bit prp, string tag, int preamble = 7,
                         int ifg = 12);
  gmii_rx_item        item;
  bytes_t             data;
  int                 words;
  int                 length;
  logic        [47:0] destination;

  words = end_fill - model.ring_words[port] - 4;
  if (words < RING_FRAME_WORDS_MIN || words > RING_FRAME_WORDS_MAX) begin
    $fatal(1, "stimulus: ring %0d fill %0d cannot reach %0d with one frame", port,
           model.ring_words[port], end_fill);
  end
  length      = 4 * words - (words == RING_FRAME_WORDS_MIN ? 0 : rng.range(0, 3));
  destination = express ? EXPRESS_MAC : HOST_MAC;
  if (prp) data = prp_frame(80 + port, 16'(ring_ordinal[port]), port, length, destination);
  else data = plain_frame(80 + port, ring_ordinal[port], length, destination);
  ring_ordinal[port]++;
  item     = make_item(data, tag, preamble);
  item.ifg = ifg;
  rx_driver[port].push(item);
  wait_item_done(item);
endtask

// Fills a ring with large frames up to one frame short of 'end_fill'. With
// 'shadow' set, a normal frame of as many words goes ahead of each one.
task automatic ring_fill(int port, int end_fill, bit express, bit prp, bit shadow = 0);
  forever begin
    int remaining;
    int step;
    remaining = end_fill - model.ring_words[port] - 4;
    if (remaining <= RING_FRAME_WORDS_MAX) break;
    step = remaining - 24 < RING_FRAME_WORDS_MAX ? remaining - 24 : RING_FRAME_WORDS_MAX;
    if (shadow) ring_expect_drop(port, model.ring_words[port] + 4 + step, 0, prp, 0);
    ring_send(port, model.ring_words[port] + 4 + step, express, prp, "fill");
  end
endtask

// a frame the model must drop, for room or above the headroom
task automatic ring_expect_drop(int port, int end_fill, bit express, bit prp, bit room,
                                int preamble = 7);
  longint previous;
  string  name;
  name     = room ? "HOST_DROP_ROOM" : "HOST_DROP_HEADROOM";
  previous = model.counted(name, port);
  ring_send(port, end_fill, express, prp, room ? "no room" : "above headroom", preamble);
  check(model.counted(name, port) == previous + 1, $sformatf(
        "stimulus: ring %0d frame to fill %0d not counted as %s", port, end_fill, name));
endtask

// a frame the model must keep
task automatic ring_expect_keep(int port, int end_fill, bit express, bit prp, int ifg = 12);
  int frames;
  frames = model.ring_frames[port];
  ring_send(port, end_fill, express, prp, "exact", 7, ifg);
  check(model.ring_frames[port] == frames + 1, $sformatf(
        "stimulus: ring %0d frame to fill %0d not kept by the model", port, end_fill));
endtask

task automatic ring_check_status(string when);
  logic [31:0] status;
  for (int port = 0; port < 2; port++) begin
    reg_read(port == 0 ? "RING_STATUS_A" : "RING_STATUS_B", status);
    check(status[12:0] == model.ring_words[port], $sformatf(
          "%s: ring %0d fill %0d, model %0d", when, port, status[12:0], model.ring_words[port]));
    check(status[24:16] == model.ring_frames[port], $sformatf(
          "%s: ring %0d frames %0d, model %0d", when, port, status[24:16],
          model.ring_frames[port]));
  end
endtask

task automatic test_ring_full();
  logic [31:0] status;

  cls_write_entry(CLS_TABLE_CLASS, 3, {EXPRESS_MAC, 64'h0}, {48'hFFFF_FFFF_FFFF, 64'h0}, 1, 1, 1,
                  3'd6);
  set_headroom(RING_FULL_HEADROOM);
  host_sink.hold  = 1;
  model.host_held = 1;
  wait_ns(100.0);

  fork
    // ring A, plain frames: one word over the headroom, then exactly on it;
    // express frames, each behind a normal frame of as many words that is
    // above the headroom; one word over the ring, then exactly full; the
    // next frame follows the full one after one idle byte and no preamble
    begin
      ring_fill(0, RING_FULL_HEADROOM + 1, 0, 0);
      ring_expect_drop(0, RING_FULL_HEADROOM + 1, 0, 0, 0);
      ring_expect_keep(0, RING_FULL_HEADROOM, 0, 0);
      ring_expect_drop(0, model.ring_words[0] + 4 + RING_FRAME_WORDS_MIN, 0, 0, 0);
      ring_fill(0, RING_WORDS + 1, 1, 0, 1);
      ring_expect_drop(0, RING_WORDS + 1, 1, 0, 1);
      ring_expect_drop(0, RING_WORDS, 0, 0, 0);
      ring_expect_keep(0, RING_WORDS, 1, 0, 1);
      ring_expect_drop(0, model.ring_words[0] + 4 + RING_FRAME_WORDS_MIN, 0, 0, 1, 0);
      ring_expect_drop(0, model.ring_words[0] + 4 + RING_FRAME_WORDS_MIN, 1, 0, 1);
    end

    // ring B, PRP frames of one node: exactly on the headroom, express up to
    // exactly full, then frames that do not fit
    begin
      ring_fill(1, RING_FULL_HEADROOM, 0, 1);
      ring_expect_keep(1, RING_FULL_HEADROOM, 0, 1);
      ring_fill(1, RING_WORDS, 1, 1);
      ring_expect_keep(1, RING_WORDS, 1, 1, 1);
      ring_expect_drop(1, model.ring_words[1] + 4 + RING_FRAME_WORDS_MIN, 1, 1, 1, 0);
      ring_expect_drop(1, model.ring_words[1] + 4 + RING_FRAME_WORDS_MAX, 0, 1, 1);
    end
  join
  wait_ns(500.0);

  check(model.ring_words[0] == RING_WORDS - 1, $sformatf(
        "stimulus: ring A model fill %0d after the full frame", model.ring_words[0]));
  ring_check_status("host stalled");
  reg_read("IRQ_STATUS", status);
  check(status[1:0] == 2'b11, $sformatf("IRQ_STATUS %08x, RX_AVAIL and RX_DROP expected", status));
  check(scoreboard.matched == 0 && host_sink.packets == 0, $sformatf(
        "%0d host packets while tready was low", host_sink.packets));

  // the host takes every kept frame in verdict order
  host_sink.hold  = 0;
  model.host_held = 0;
  drain();
  ring_check_status("after the drain");
  reg_write("IRQ_STATUS", 32'h2);
  reg_read("IRQ_STATUS", status);
  check(status[1:0] == 2'b00, $sformatf("IRQ_STATUS %08x after clearing RX_DROP", status));

  // both rings take frames again after their wrap
  for (int index = 0; index < 6; index++) begin
    bytes_t plain_data;
    bytes_t prp_data;
    plain_data = plain_frame(82, index, rng.range(64, 600), index % 2 ? EXPRESS_MAC : HOST_MAC);
    prp_data   = prp_frame(81, 16'(ring_ordinal[1] + index), 1, rng.range(64, 600));
    void'(rx_driver[0].queue_frame(plain_data, 7, 12, "after wrap"));
    void'(rx_driver[1].queue_frame(prp_data, 7, 12, "after wrap"));
  end
  drain();
  ring_check_status("after the wrap");
endtask

// ===========================================================================
// Interrupt of the receive rings: RX_AVAIL level, RX_DROP sticky
// ===========================================================================

// o_irq and the two ring bits of IRQ_STATUS against the model
task automatic check_rx_irq(logic [1:0] enable, bit dropped, string when);
  logic [1:0] want_status;
  logic       want_irq;
  repeat (4) @(posedge core_clk);
  want_status = {dropped, model.ring_frames[0] > 0 || model.ring_frames[1] > 0};
  want_irq    = |(want_status & enable);
  check(irq === want_irq, $sformatf(
        "o_irq %0b %s, IRQ_STATUS model %02b, IRQ_ENABLE %02b", irq, when, want_status, enable));
  reg_expect("IRQ_STATUS", {30'h0, want_status}, 32'h0000_0003);
endtask

task automatic test_rx_irq();
  gmii_rx_item item;
  bit          dropped;

  dropped         = 0;
  host_sink.hold  = 1;
  model.host_held = 1;
  check_rx_irq(2'b00, dropped, "at the start");

  // a waiting frame sets RX_AVAIL, seen on o_irq only once enabled
  item = make_item(plain_frame(84, 0, 200), "avail");
  send_one(0, item);
  wait_ns(500.0);
  check_rx_irq(2'b00, dropped, "with a frame waiting and nothing enabled");
  reg_write("IRQ_ENABLE", 32'h1);
  check_rx_irq(2'b01, dropped, "with a frame waiting");
  item = make_item(prp_frame(85, 16'd7, 1, 300), "avail");
  send_one(1, item);
  wait_ns(500.0);
  check_rx_irq(2'b01, dropped, "with a frame waiting on each ring");

  // RX_AVAIL is a level: a write of one changes nothing, taking the frames
  // clears it
  reg_write("IRQ_STATUS", 32'h1);
  check_rx_irq(2'b01, dropped, "after a write of one to RX_AVAIL");
  host_sink.hold  = 0;
  model.host_held = 0;
  drain();
  check_rx_irq(2'b01, dropped, "after the host took the frames");

  // a frame above the headroom sets RX_DROP, which stays after the ring is
  // empty and is cleared by a write of one only
  set_headroom(16);
  item = make_item(plain_frame(84, 1, 64), "above headroom");
  send_one(0, item);
  wait_ns(500.0);
  dropped = 1;
  check(model.counted("HOST_DROP_HEADROOM", 0) == 1, "stimulus: the frame was not dropped");
  check_rx_irq(2'b01, dropped, "after a drop with RX_DROP disabled");
  reg_write("IRQ_ENABLE", 32'h2);
  check_rx_irq(2'b10, dropped, "after a drop");
  wait_ns(2000.0);
  reg_write("IRQ_STATUS", 32'h1);
  check_rx_irq(2'b10, dropped, "after a write of one to RX_AVAIL only");
  reg_write("IRQ_STATUS", 32'h2);
  dropped = 0;
  check_rx_irq(2'b10, dropped, "after RX_DROP was cleared");

  // an express frame above the headroom is kept; ring B filled to the last
  // word then drops one for room
  cls_write_entry(CLS_TABLE_CLASS, 3, {EXPRESS_MAC, 64'h0}, {48'hFFFF_FFFF_FFFF, 64'h0}, 1, 1, 1,
                  3'd2);
  host_sink.hold  = 1;
  model.host_held = 1;
  item            = make_item(plain_frame(84, 2, 64, EXPRESS_MAC), "express");
  send_one(1, item);
  wait_ns(500.0);
  check(model.ring_frames[1] == 1, "stimulus: the express frame was not kept");
  check_rx_irq(2'b10, dropped, "with an express frame kept above the headroom");
  ring_fill(1, RING_WORDS, 1, 0);
  ring_expect_keep(1, RING_WORDS, 1, 0);
  ring_expect_drop(1, model.ring_words[1] + 4 + RING_FRAME_WORDS_MIN, 1, 0, 1);
  dropped = 1;
  wait_ns(500.0);
  reg_write("IRQ_ENABLE", 32'h0);
  check_rx_irq(2'b00, dropped, "with ring B full and nothing enabled");
  reg_write("IRQ_ENABLE", 32'h3);
  check_rx_irq(2'b11, dropped, "with ring B full");
  host_sink.hold  = 0;
  model.host_held = 0;
  drain();
  reg_write("IRQ_STATUS", 32'h2);
  dropped = 0;
  check_rx_irq(2'b11, dropped, "at the end");
endtask

// ===========================================================================
// Last good frame's stamp in TS_x_NS and its seconds snapshot
// ===========================================================================

localparam logic [31:0] LAST_STAMP_SECONDS = 32'h2345_6789;

function automatic real ptp_now_ns();
  return model.clock.mono_at($realtime) + real'(model.clock.ptp_offset_ns);
endfunction

// PTP seconds of a frame's SFD stamp in the model
function automatic longint stamp_seconds(gmii_rx_item item);
  return (longint'(model.stamp_of(item)) + model.clock.ptp_offset_ns) / 64'd1_000_000_000;
endfunction

task automatic check_stamp_words(int port, gmii_rx_item item, logic [31:0] nanoseconds,
                                 logic [31:0] seconds_low, logic [31:0] seconds_high,
                                 string when);
  longint stamp;
  real    error_ns;
  check(nanoseconds[31:30] == 2'b10 && seconds_high == 0, $sformatf(
        "port %0d %s: TS_NS %08x, TS_SEC_HI %08x", port, when, nanoseconds, seconds_high));
  stamp    = longint'(seconds_low) * 64'd1_000_000_000 + longint'(nanoseconds[29:0]);
  error_ns = real'(stamp - model.clock.ptp_offset_ns) - model.stamp_of(item);
  check(error_ns <= 4.0 && error_ns >= -4.0, $sformatf(
        "port %0d %s: stamp %0d.%09d off by %0.3f ns from frame %0d", port, when, seconds_low,
        nanoseconds[29:0], error_ns, item.id));
endtask

task automatic check_last_stamp(int port, gmii_rx_item item, string when);
  logic [31:0] nanoseconds;
  logic [31:0] seconds_low;
  logic [31:0] seconds_high;
  reg_read(port == 0 ? "TS_A_NS" : "TS_B_NS", nanoseconds);
  reg_read(port == 0 ? "TS_A_SEC_LO" : "TS_B_SEC_LO", seconds_low);
  reg_read(port == 0 ? "TS_A_SEC_HI" : "TS_B_SEC_HI", seconds_high);
  check_stamp_words(port, item, nanoseconds, seconds_low, seconds_high, when);
endtask

task automatic test_rx_last_stamp();
  gmii_rx_item        good;
  gmii_rx_item        early;
  gmii_rx_item        late;
  gmii_rx_item        item;
  bytes_t             data;
  logic        [31:0] nanoseconds;
  logic        [31:0] seconds_low;
  logic        [31:0] seconds_high;
  real                boundary_ns;

  // frames to DROP_MAC are not for the host
  cls_write_entry(CLS_TABLE_CLASS, 5, {DROP_MAC, 64'h0}, {48'hFFFF_FFFF_FFFF, 64'h0}, 1, 0);
  set_ptp_time(LAST_STAMP_SECONDS, 30'd999_940_000);
  boundary_ns = real'(longint'(LAST_STAMP_SECONDS) + 1) * 1.0e9;
  for (int port = 0; port < 2; port++) begin
    reg_read(port == 0 ? "TS_A_NS" : "TS_B_NS", nanoseconds);
    check(nanoseconds == 0, $sformatf(
          "port %0d: TS_NS %08x before any good frame", port, nanoseconds));
  end

  // a good frame that is not for the host sets the stamp of its port only
  good = make_item(plain_frame(86, 0, 90, DROP_MAC), "not for the host");
  send_one(0, good);
  wait_ns(300.0);
  check(model.counted("RX_GOOD", 0) == 1 && model.counted("HOST_NON_PRP", 0) == 0,
        "stimulus: the model took the first frame for the host");
  check_last_stamp(0, good, "after a good frame not for the host");
  reg_read("TS_B_NS", nanoseconds);
  check(nanoseconds == 0, $sformatf("TS_B_NS %08x after a frame on port A only", nanoseconds));

  // frames with a bad status leave it
  data = plain_frame(86, 1, 100);
  data[40] ^= 8'h01;
  item = make_item(data, "crc error");
  send_one(0, item);
  item = make_item(plain_frame(86, 2, 40), "runt");
  send_one(0, item);
  item = make_item(plain_frame(86, 3, 100), "rx_er");
  item.er_at = 30;
  send_one(0, item);
  wait_ns(300.0);
  check(model.counted("RX_CRC_ERR", 0) == 1 && model.counted("RX_RUNT", 0) == 1
        && model.counted("RX_RX_ER", 0) == 1, "stimulus: the bad frames were not counted as such");
  check_last_stamp(0, good, "after frames with a bad status");

  // the snapshot: a frame of the next second ends between the TS_A_NS read
  // and the reads of the seconds, which still belong to the earlier stamp
  early = make_item(plain_frame(86, 4, 120), "early");
  send_one(0, early);
  wait_ns(300.0);
  check(stamp_seconds(early) == longint'(LAST_STAMP_SECONDS),
        "stimulus: the early frame is past the second");
  reg_read("TS_A_NS", nanoseconds);
  while (ptp_now_ns() < boundary_ns + 1000.0) wait_ns(500.0);
  late = make_item(plain_frame(86, 5, 120, DROP_MAC), "late");
  send_one(0, late);
  wait_ns(300.0);
  check(stamp_seconds(late) == longint'(LAST_STAMP_SECONDS) + 1,
        "stimulus: the late frame is not in the next second");
  reg_read("TS_A_SEC_LO", seconds_low);
  reg_read("TS_A_SEC_HI", seconds_high);
  check_stamp_words(0, early, nanoseconds, seconds_low, seconds_high, "snapshot across a frame");
  check_last_stamp(0, late, "after the late frame");

  // port B keeps its own stamp
  item = make_item(plain_frame(87, 0, 64), "port B");
  send_one(1, item);
  wait_ns(300.0);
  check_last_stamp(1, item, "after a frame on port B");
  check_last_stamp(0, late, "after a frame on port B");
  drain();
endtask

// ===========================================================================
// A window jump and a copy behind it, decided in one cycle
// ===========================================================================

// The drivers end copies on one edge in no fixed order, while the block
// decides port A first; the model therefore takes port B's copy after A's.
task automatic send_same_end(bytes_t frame_a, bytes_t frame_b, string tag, real b_later_ns = 0.0);
  gmii_rx_item item_a;
  gmii_rx_item item_b;
  realtime     start;
  start             = $realtime + 20.0;
  item_a            = make_item(frame_a, tag);
  item_b            = make_item(frame_b, tag);
  item_a.not_before = start;
  item_b.not_before = start + b_later_ns;
  if (b_later_ns == 0.0) rx_driver[1].listener = null;
  rx_driver[0].push(item_a);
  rx_driver[1].push(item_b);
  wait_item_done(item_a);
  wait_item_done(item_b);
  if (b_later_ns == 0.0) begin
    rx_driver[1].listener = model;
    check(item_a.t_end == item_b.t_end, $sformatf(
          "stimulus: %s copies ended at %0.3f and %0.3f ns", tag, item_a.t_end, item_b.t_end));
    model.frame_end(item_b);
  end
endtask

// Each variant starts from a core reset, so that node X's pair is the first
// good PRP frame after it. Port A's frame moves base by 'jump' (row C4) in
// the cycle in which port B's copy of the old number ends; with a jump of 64
// or more that copy lies behind the window (C5) and is delivered again.
task automatic test_rx_dd_same_cycle();
  int  jumps  [4] = '{64, 65, 63, 64};
  real later  [4] = '{0.0, 0.0, 0.0, 960.0};
  for (int variant = 0; variant < 4; variant++) begin
    int          node;
    logic [15:0] first;
    logic [15:0] ahead;
    logic [63:0] key;
    string       what;
    node  = 900 + variant;
    first = 16'(1000 * (variant + 1));
    ahead = first + 16'(jumps[variant]);
    what  = $sformatf("jump of %0d, LAN B %0.0f ns later", jumps[variant], later[variant]);
    if (variant > 0) begin
      core_reset(rng.range(1, 8));
      wait_ns(1500.0);
    end
    $display("[%0.3f ns] %s", $realtime, what);

    // the pair in the same cycle (N1, C1), then the jump on A and the old
    // number on B; one frame on the wire takes 960 ns with its gap
    send_same_end(prp_frame(node, first, 0, 100), prp_frame(node, first, 1, 100), "pair");
    wait_ns(2000.0);
    send_same_end(prp_frame(node, ahead, 0, 100), prp_frame(node, first, 1, 100), "jump",
                  later[variant]);
    drain();
    check_counters();

    // host copies and counters as the rows give them
    key = {node_mac(node), first};
    check(scoreboard.prp_delivered.exists(key) && scoreboard.prp_delivered[key] == (
          jumps[variant] >= 64 ? 2 : 1), $sformatf(
          "%s: RCT %0d reached the host %0d times", what, first,
          scoreboard.prp_delivered.exists(key) ? scoreboard.prp_delivered[key] : 0));
    key = {node_mac(node), ahead};
    check(scoreboard.prp_delivered.exists(key) && scoreboard.prp_delivered[key] == 1, $sformatf(
          "%s: RCT %0d did not reach the host once", what, ahead));
    reg_expect("DD.NODE_NEW", 1);
    reg_expect("DD.DUPLICATE", jumps[variant] >= 64 ? 1 : 2);
    reg_expect("DD.OUT_OF_WINDOW", jumps[variant] >= 64 ? 1 : 0);
  end
endtask

// ===========================================================================
// A receive clock that does not run at power-up
// ===========================================================================

// PRP, plain and subscribed frames on one port, all of them to the host
task automatic late_clock_traffic(int port, int ordinal, inout logic [15:0] seq);
  for (int index = 0; index < 6; index++) begin
    void'(rx_driver[port].queue_frame(prp_frame(950, seq, port, 64 + 8 * index), 7, 12, "prp"));
    seq++;
    void'(rx_driver[port].queue_frame(plain_frame(951, 8 * ordinal + index, 80), 7, 12, "plain"));
  end
  void'(rx_driver[port].queue_frame(sub_frame(3, 1, 32'(ordinal), 2000, 11'(ordinal * 9), 1, seq,
                                              port), 7, 12, "sub"));
  seq++;
  wait_rx_idle();
endtask

// The test line holds one receive clock from time zero (+held_rx_a or
// +held_rx_b) and starts from random state, because a node must work on one
// LAN while the other LAN's PHY gives no receive clock. While that port's
// clock is stopped and its reset low, it must deliver nothing and the other
// LAN must work alone; once its clock runs and its reset has ended, the port
// works as after any reset.
task automatic test_rx_clock_late();
  int          dead;
  int          live;
  logic [15:0] seq;
  gmii_rx_item item_a;
  gmii_rx_item item_b;
  check(gmii_hold[RX_A] != gmii_hold[RX_B], "stimulus: exactly one receive clock must be held");
  dead = gmii_hold[RX_A] ? 0 : 1;
  live = 1 - dead;
  seq  = 16'h0100;
  sub_config_base(3);

  // the live LAN alone, while the other port's clock is stopped
  for (int round = 0; round < 3; round++) begin
    late_clock_traffic(live, round, seq);
    wait_ns(3000.0);
  end
  drain();
  check_counters();
  check_all_subs(1);
  check_sub_events();
  check_sub_counters();
  check(rx_driver[dead].sent == 0 && model.counted("RX_GOOD", dead) == 0,
        "stimulus: frames sent on the stopped port");

  // the clock starts and the port leaves its reset
  if (dead == 0) gmii_hold[RX_A] = 0;
  else gmii_hold[RX_B] = 0;
  rx_reset(dead, rng.range(2, 12));
  wait_ns(1500.0);

  // the port now works on its own and in pairs
  late_clock_traffic(dead, 3, seq);
  for (int index = 0; index < 6; index++) begin
    send_pair(952, 16'(index), 64 + 40 * index, real'(rng.range(-200, 200)), item_a, item_b);
    wait_item_done(item_a);
    wait_item_done(item_b);
  end
  sub_pair(3, 2, 0, 11'h2A5, seq, 0.0, item_a, item_b);
  seq++;
  drain();
  check(model.counted("RX_GOOD", dead) > 0, "stimulus: no good frame on the started port");
  check_counters();
  check_all_subs(1);
  check_sub_events();
  check_sub_counters();
endtask
