// =============================================================================
// tbr_prp_tb_rx2_tests.svh : PRP tag rule, reboot skews and stepped time
// =============================================================================

task automatic run_rx2_test(string name);
  case (name)
    "rx_vlan_rule":   test_rx_vlan_rule();
    "rx_reboot_skew": test_rx_reboot_skew();
    "rx_time_steps":  test_rx_time_steps();
    "rx_dd_late_pair": test_rx_dd_late_pair();
    default:          run_sub2_test(name);
  endcase
endtask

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
