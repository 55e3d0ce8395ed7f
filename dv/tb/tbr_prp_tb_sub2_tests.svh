// =============================================================================
// tbr_prp_tb_sub2_tests.svh : supervision at full size, queue and resets
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

localparam logic [47:0] GOOSE_GROUP = 48'h01_0C_CD_01_20_01;

// the members of sub_base: dataset elements 0 to 7, then elements 0, 2 and
// 3 of the structure at element 8
function automatic void base_positions(output logic [15:0] position[32]);
  foreach (position[index]) position[index] = '0;
  for (int index = 0; index < 8; index++) position[index] = 16'(index);
  position[8]  = {1'b1, 7'd0, 8'd8};
  position[9]  = {1'b1, 7'd2, 8'd8};
  position[10] = {1'b1, 7'd3, 8'd8};
endfunction

// the same frame shape read with the members in another order of elements
function automatic void shifted_positions(output logic [15:0] position[32]);
  foreach (position[index]) position[index] = '0;
  for (int index = 0; index < 6; index++) position[index] = 16'(index + 2);
  position[6] = {1'b1, 7'd0, 8'd8};
  position[7] = {1'b1, 7'd3, 8'd8};
endfunction

function automatic logic [15:0] sub_appid(int sub);
  return 16'h4000 + 16'(sub);
endfunction

// subscription 'sub' matches the GOOSE group and its own APPID
task automatic sub_config_base(int sub, int members = 11);
  logic [15:0] position[32];
  base_positions(position);
  sub_setup(sub, {GOOSE_GROUP, 16'h0, 16'h0, sub_appid(sub), 16'h0}, {
            48'hFFFF_FFFF_FFFF, 16'h0, 16'h0, 16'hFFFF, 16'h0}, members, position);
endtask

// A GOOSE frame of a subscription, with 'padding' bytes after the PDU that
// the walker does not parse, and a PRP trailer for the port when 'prp'.
function automatic bytes_t sub_frame(int sub, logic [31:0] stnum, logic [31:0] sqnum,
                                     logic [31:0] tal, logic [10:0] booleans, bit prp,
                                     logic [15:0] seq, int port, int padding = 0);
  bytes_t frame;
  frame = strip(goose_frame("sub_base", stnum, sqnum, tal, booleans), 4);
  put48(frame, 6, node_mac(700 + sub));
  put16(frame, 14, sub_appid(sub));
  for (int index = 0; index < padding; index++) frame.push_back(8'(index));
  if (prp) return append_fcs(add_rct(frame, seq, lan_of(port)));
  return append_fcs(frame);
endfunction

// both copies of a subscribed frame, port B 'skew_ns' behind port A
task automatic sub_pair(int sub, logic [31:0] stnum, logic [31:0] sqnum, logic [10:0] booleans,
                        logic [15:0] seq, real skew_ns, output gmii_rx_item item_a,
                        output gmii_rx_item item_b, input int padding = 0,
                        input logic [31:0] tal = 2000);
  realtime start;
  start  = $realtime + 10.0;
  item_a = make_item(sub_frame(sub, stnum, sqnum, tal, booleans, 1, seq, 0, padding), "sub A");
  item_b = make_item(sub_frame(sub, stnum, sqnum, tal, booleans, 1, seq, 1, padding), "sub B");
  item_a.not_before = skew_ns < 0 ? start - skew_ns : start;
  item_b.not_before = skew_ns < 0 ? start : start + skew_ns;
  rx_driver[0].push(item_a);
  rx_driver[1].push(item_b);
endtask

// outputs, status words and registers of every subscription against the model
task automatic check_all_subs(bit registers = 1);
  int output_errors;
  output_errors = 0;
  for (int sub = 0; sub < 128; sub++) begin
    sub_state state;
    state = model.supervision.subs[sub];
    if (sub_data[sub] !== state.dataset || sub_quality[sub] !== state.quality) begin
      output_errors++;
      if (output_errors <= 8) begin
        $display("  subscription %0d: data %08x quality %0d, model %08x %0d", sub, sub_data[sub],
                 sub_quality[sub], state.dataset, state.quality);
      end
    end
  end
  check(output_errors == 0, $sformatf("%0d subscriptions differ from the model", output_errors));
  if (!registers) return;
  for (int sub = 0; sub < 128; sub++) begin
    logic     [31:0] value [4];
    sub_state        state;
    state = model.supervision.subs[sub];
    for (int word = 0; word < 4; word++) begin
      axil_read(reg_address("SUB.SUB_STATUS0") + 16 * sub + 4 * word, value[word]);
    end
    check(
        value[0][2:0] == state.quality && value[0][4] == state.known
          && value[0][5] == state.running && value[0][8] == state.enable
          && value[1] == state.dataset && value[2] == (state.known ? state.stnum : 0)
          && value[3] == (state.known ? state.sqnum : 0),
        $sformatf(
        "status of subscription %0d: %08x %08x %0d %0d, model quality %0d known %0d data %08x st %0d sq %0d",
        sub,
        value[0],
        value[1],
        value[2],
        value[3],
        state.quality,
        state.known,
        state.dataset,
        state.stnum,
        state.sqnum
        ));
  end
endtask

task automatic clear_event_overflow();
  reg_write("SUB.EVQ_STATUS", 32'h0000_0100);
  model.supervision.overflow = 0;
endtask

// o_irq with only the supervision source enabled
task automatic check_sub_irq(string when);
  logic want;
  repeat (4) @(posedge core_clk);
  want = model.supervision.events.size() > 0 || model.supervision.overflow;
  check(irq === want, $sformatf("o_irq %0b %s, model %0b", irq, when, want));
  reg_expect("IRQ_STATUS", {29'h0, want, 2'b00}, 32'h0000_0004);
endtask

// ===========================================================================
// All 128 subscriptions receiving frames
// ===========================================================================

task automatic test_sub_full();
  logic [15:0] seq;
  logic [10:0] booleans[128];
  seq = 16'h2000;
  for (int sub = 0; sub < 128; sub++) sub_config_base(sub);
  check_all_subs();

  // three rounds: the first frame of every subscription, a new state, and a
  // next copy with a dataset that must not change
  for (int round = 0; round < 3; round++) begin
    $display("round %0d of 128 subscriptions at %0.0f ns", round, $realtime);
    for (int sub = 0; sub < 128; sub++) begin
      gmii_rx_item item_a;
      gmii_rx_item item_b;
      booleans[sub] = (round == 2) ? booleans[sub] : 11'(rng.next32());
      sub_pair(sub, 32'(1 + (round > 0)), 32'(round == 2), booleans[sub], seq++,
               real'(rng.range(-300, 300)), item_a, item_b);
      while (rx_driver[0].pending.size() > 3 || rx_driver[1].pending.size() > 3) begin
        @(posedge core_clk);
      end
    end
    drain();
    wait_ns(1000.0);
    check_all_subs();
    check_sub_events();
    if (model.supervision.overflow) clear_event_overflow();
  end
  check(model.supervision.dropped > 0, "stimulus: the full population never filled the queue");

  // a new state with a time allowed to live of 1 ms on every subscription,
  // then silence: all 128 expire, and the queue keeps the first 32 expiries
  for (int sub = 0; sub < 128; sub++) begin
    gmii_rx_item item_a;
    gmii_rx_item item_b;
    sub_pair(sub, 3, 0, booleans[sub], seq++, real'(rng.range(-300, 300)), item_a, item_b, 0, 1);
    while (rx_driver[0].pending.size() > 3 || rx_driver[1].pending.size() > 3) begin
      @(posedge core_clk);
    end
  end
  drain();
  wait_ns(1000.0);
  check_all_subs(0);
  check_sub_events();
  if (model.supervision.overflow) clear_event_overflow();
  wait_ns(model.supervision.expiry_time(127) - $realtime + 5000.0);
  model.supervision.expire_until($realtime);
  check(model.supervision.counted("CNT_EXPIRED") == 128, "stimulus: not every subscription expired");
  check_all_subs(1);
  check_sub_events();
  if (model.supervision.overflow) clear_event_overflow();
  check_sub_counters();
  $display("subscriptions 128, frame commits %0d, events dropped %0d", model.supervision.commits,
           model.supervision.dropped);
  check(model.supervision.commits >= 2 * 128, "stimulus: too few frame commits");
endtask

// ===========================================================================
// Change-event queue overflow
// ===========================================================================

task automatic test_sub_evq_overflow();
  logic [31:0] status;
  reg_write("IRQ_ENABLE", 32'h0000_0004);
  sub_config_base(7);
  check_sub_irq("after configuration");

  // 40 changes of state, on port A alone, with nobody reading: 32 entries
  // stay and 8 are dropped
  for (int index = 0; index < 40; index++) begin
    gmii_rx_item item;
    item = make_item(sub_frame(7, 32'(10 + index), 0, 2000, 11'(index * 97 + 1), 0, 0, 0), "evq");
    rx_driver[0].push(item);
    wait_item_done(item);
  end
  drain();
  wait_ns(500.0);
  check(model.supervision.events.size() == 32 && model.supervision.dropped == 8,
        "stimulus: model queue not at 32 entries with 8 dropped");
  reg_read("SUB.EVQ_STATUS", status);
  check(status[5:0] == 32 && status[8], $sformatf("EVQ_STATUS %08x with a full queue", status));
  check_sub_irq("with a full queue");

  // reading every entry leaves the overflow flag, and the interrupt, set
  check_sub_events();
  check_sub_irq("with an empty queue and the overflow flag");

  // a write without bit 8 changes nothing; a write of 1 clears it
  reg_write("SUB.EVQ_STATUS", 32'h0000_003F);
  reg_expect("SUB.EVQ_STATUS", 32'h0000_0100);
  clear_event_overflow();
  reg_expect("SUB.EVQ_STATUS", 32'h0000_0000);
  check_sub_irq("after the overflow flag was cleared");

  // the queue works again, and the 32 entries after a second overflow are
  // the oldest ones
  for (int index = 0; index < 35; index++) begin
    gmii_rx_item item;
    item = make_item(sub_frame(7, 32'(100 + index), 0, 2000, 11'(index * 31 + 2), 0, 0, 0), "evq");
    rx_driver[0].push(item);
    if (index == 2) begin
      wait_item_done(item);
      wait_ns(500.0);
      reg_expect("SUB.EVQ_STATUS", 32'h0000_0003);
    end
  end
  drain();
  wait_ns(500.0);
  check_sub_irq("after a second overflow");
  check_sub_events();
  clear_event_overflow();
  check_sub_irq("at the end");
  check_sub_counters();
endtask

// ===========================================================================
// Reconfiguration under traffic
// ===========================================================================

task automatic sub_stage(int members, logic [15:0] position[32], bit enable);
  reg_write("SUB.STG_CONFIG", {18'h0, 6'(members), 7'h0, enable});
  reg_write("SUB.STG_TAGS", 32'h0000_AB61);
  for (int pair = 0; pair < 16; pair++) begin
    axil_write(reg_address("SUB.STG_MEMBER0") + 4 * pair, {position[2*pair+1], position[2*pair]});
  end
endtask

// the commit of the staged configuration; a frame of the subscription
// whose walk has started and which has not ended meets it
task automatic sub_commit(int sub, int members, logic [15:0] position[32], bit enable);
  realtime from;
  from = $realtime;
  model.supervision.abort_sub  = sub;
  model.supervision.abort_from = from;
  model.supervision.abort_to   = from + 1.0e6;
  reg_write("SUB.SUB_COMMAND", {22'h0, 2'd0, 1'b0, 7'(sub)});
  model.supervision.configure(sub, enable, members, position, 8'h61, 8'hAB, from, $realtime);
  model.supervision.abort_to = $realtime;
endtask

task automatic test_sub_reconfig();
  logic        [15:0] base       [32];
  logic        [15:0] shifted    [32];
  logic        [15:0] chosen     [32];
  logic        [15:0] seq;
  logic        [31:0] sqnum;
  logic        [31:0] loaded;
  int                 aborted_before;

  base_positions(base);
  shifted_positions(shifted);
  sub_config_base(9);
  sub_config_base(10);
  seq   = 16'h3000;
  sqnum = 0;

  for (int round = 0; round < 8; round++) begin
    gmii_rx_item item_a;
    gmii_rx_item item_b;
    gmii_rx_item other;
    bit          mid_frame;
    bit          use_shifted;
    bit          enable;
    mid_frame   = round % 2 == 0;
    use_shifted = round % 4 < 2;
    enable      = round != 5;

    // steady traffic of both subscriptions; subscription 9 repeats one state
    for (int index = 0; index < 3; index++) begin
      sub_pair(9, 5, sqnum++, 11'h2A5, seq++, real'(rng.range(-80, 80)), item_a, item_b, 40);
      sub_pair(10, 3, 32'(round * 4 + index), 11'(round), seq++, 0.0, item_a, item_b, 40);
    end
    drain();
    if (use_shifted) chosen = shifted;
    else chosen = base;
    sub_stage(use_shifted ? 8 : 11, chosen, enable);

    // the commit lands inside a long frame of subscription 9 after its walk
    // has started, or on an idle wire
    aborted_before = model.supervision.aborted;
    if (mid_frame) begin
      sub_pair(9, 5, sqnum++, 11'h2A5, seq++, real'(rng.range(-80, 80)), item_a, item_b, 900);
      while (!(item_a.t_sfd > 0.0 && item_b.t_sfd > 0.0)) @(posedge core_clk);
      wait_ns(2000.0);
    end
    sub_commit(9, use_shifted ? 8 : 11, chosen, enable);
    drain();
    if (mid_frame && enable) begin
      check(model.supervision.aborted == aborted_before + 1, "stimulus: no frame met the commit");
    end
    check_all_subs(0);

    // the load command returns the committed configuration
    reg_write("SUB.SUB_COMMAND", {22'h0, 2'd1, 1'b0, 7'd9});
    reg_read("SUB.STG_CONFIG", loaded);
    check(loaded == {18'h0, 6'(use_shifted ? 8 : 11), 7'h0, enable}, $sformatf(
          "STG_CONFIG after a load %08x", loaded));

    // the frames after the commit are walked with the new configuration
    for (int index = 0; index < 3; index++) begin
      sub_pair(9, 5, sqnum++, 11'h2A5, seq++, real'(rng.range(-80, 80)), item_a, item_b, 40);
    end
    drain();
    wait_ns(500.0);
    check_all_subs(round % 4 == 3);
    check_sub_events();
  end
  check_sub_counters();
endtask

// ===========================================================================
// Core reset in the middle of a subscribed frame
// ===========================================================================

task automatic test_sub_core_reset();
  int lengths[3] = '{1, 4, 40};
  logic [15:0] seq;
  seq = 16'h4000;

  foreach (lengths[round]) begin
    gmii_rx_item item_a;
    gmii_rx_item item_b;
    logic [31:0] value;

    reg_write("IRQ_ENABLE", 32'h0000_0004);
    sub_config_base(11);
    sub_config_base(12);
    sub_pair(11, 1, 0, 11'h155, seq++, 0.0, item_a, item_b);
    sub_pair(12, 1, 0, 11'h0AA, seq++, 0.0, item_a, item_b);
    drain();
    wait_ns(500.0);
    check_all_subs(0);
    check_sub_irq("before the reset");

    // a long frame of a new state is in its walk when the core is reset
    sub_pair(11, 2, 0, 11'h3FF, seq++, real'(rng.range(-100, 100)), item_a, item_b, 900);
    while (!(item_a.t_sfd > 0.0 && item_b.t_sfd > 0.0)) @(posedge core_clk);
    wait_ns(real'(rng.range(600, 6000)));
    core_reset(lengths[round]);

    // every subscription output is 0 from the reset on, and stays so
    repeat (2) @(posedge core_clk);
    check_all_subs(0);
    check(irq === 1'b0, "o_irq high after a core reset");
    wait_item_done(item_a);
    wait_item_done(item_b);
    wait_ns(1000.0);
    check_all_subs(1);
    reg_expect("SUB.EVQ_STATUS", 0);
    reg_expect("SUB.EVQ_ENTRY0", 0);
    reg_expect("SUB.GSUB_INFO", 32'h0020_2080);
    reg_read("SUB.GSUB_NOW_US", value);
    check(longint'(value) <= model.supervision.now_us($realtime) + 1
          && longint'(value) + 2 >= model.supervision.now_us($realtime), $sformatf(
          "GSUB_NOW_US %0d after the reset, model %0d", value, model.supervision.now_us($realtime)));
    check_sub_counters();
    check_counters();

    // the frame cut by the reset is gone; the subscription starts afresh
    sub_config_base(11);
    sub_pair(11, 7, 0, 11'h0F0, seq++, 0.0, item_a, item_b);
    drain();
    wait_ns(500.0);
    check_all_subs(0);
    check_sub_events();
    check_sub_counters();
  end
endtask

// ===========================================================================
// Walker input buffers under back-to-back frames
// ===========================================================================

// Both ports at line rate with minimum gaps: short plain frames between
// subscribed frames of every BER form. A port delivers at most one word
// per 18 cycles on average and a walker takes a word in 4, so no start
// word finds an input buffer full and no frame is overrun.
task automatic test_sub_start_lost();
  string       forms[5] = '{"sub_base", "sub_long1", "sub_long2", "sub_long4", "sub_tagged"};
  logic [15:0] seq;
  logic [31:0] value;
  seq = 16'h5000;
  for (int sub = 0; sub < 4; sub++) sub_config_base(sub);
  for (int round = 0; round < 60; round++) begin
    int     sub;
    bytes_t frame;
    sub   = round % 4;
    frame = strip(goose_frame(forms[round%5], 32'(round + 1), 0, 2000, 11'(round * 5)), 4);
    put48(frame, 6, node_mac(700 + sub));
    if (get16(frame, 12) == 16'h8100) put16(frame, 18, sub_appid(sub));
    else put16(frame, 14, sub_appid(sub));
    for (int port = 0; port < 2; port++) begin
      void'(rx_driver[port].queue_frame(append_fcs(add_rct(frame, seq, lan_of(port))), 7, 12,
                                        "sub"));
      for (int index = 0; index < 3; index++) begin
        void'(rx_driver[port].queue_frame(plain_frame(95 + port, round * 4 + index, 64), 7, 12,
                                          "short"));
      end
    end
    seq++;
    while (rx_driver[0].pending.size() > 6 || rx_driver[1].pending.size() > 6) begin
      @(posedge core_clk);
    end
  end
  drain();

  // bursts of runts of one to eight bytes with no preamble and one idle
  // byte, a frame every 24 to 80 ns, each burst followed at once by a
  // subscribed frame; a runt is not walked, so the walker takes its words
  // one a cycle
  for (int round = 0; round < 20; round++) begin
    bytes_t frame;
    frame = strip(goose_frame("sub_base", 32'(100 + round), 0, 2000, 11'(round * 3)), 4);
    put48(frame, 6, node_mac(700 + round % 4));
    put16(frame, 14, sub_appid(round % 4));
    for (int port = 0; port < 2; port++) begin
      for (int index = 0; index < 30; index++) begin
        bytes_t runt;
        int     size;
        size = rng.range(1, 8);
        for (int octet = 0; octet < size; octet++) runt.push_back(8'(rng.next32()));
        void'(rx_driver[port].queue_frame(runt, 0, 1, "runt"));
      end
      void'(rx_driver[port].queue_frame(append_fcs(add_rct(frame, seq, lan_of(port))), 0, 1,
                                        "sub after runts"));
    end
    seq++;
    while (rx_driver[0].pending.size() > 8 || rx_driver[1].pending.size() > 8) begin
      @(posedge core_clk);
    end
  end
  drain();
  wait_ns(500.0);
  check(model.supervision.commits >= 55, "stimulus: too few subscribed frames committed");
  reg_read("SUB.CNT_START_LOST", value);
  check(value == 0, $sformatf("CNT_START_LOST %0d at line rate with minimum gaps", value));
  check_all_subs(1);
  check_sub_events();
  check_sub_counters();
endtask

// ===========================================================================
// Element headers across the end of their parent
// ===========================================================================

// one member, index 0 of the structure at dataset element 0
task automatic sub_config_nested(logic [7:0] dataset_tag);
  logic [15:0] position[32];
  foreach (position[index]) position[index] = '0;
  position[0] = {1'b1, 7'd0, 8'd0};
  sub_setup(SUB_INDEX, {GOOSE_GROUP, 16'h0, 16'h0, 16'h2001, 16'h0}, {
            48'hFFFF_FFFF_FFFF, 16'h0, 16'h0, 16'hFFFF, 16'h0}, 1, position, 1, 8'h61,
            dataset_tag);
endtask

// A malformed or cut-off frame between two good frames of one state: the
// fault is counted and changes nothing, and the next copy is committed.
// nest0 is the value byte of the member, patched from booleans[8].
task automatic sub_fault_between(string good, string fault, bit prp, logic [31:0] stnum,
                                 inout logic [31:0] sqnum, inout logic [15:0] seq);
  sub_send(goose_frame(good, stnum, sqnum, 2000, 11'h100), 1, seq);
  seq++;
  sqnum++;
  $display("[%0.3f ns] %s between copies of %s", $realtime, fault, good);
  sub_send(goose_frame(fault, stnum, sqnum, 2000, 11'h000), prp, seq);
  if (prp) seq++;
  check_sub_counters();
  check_sub_status();
  sub_send(goose_frame(good, stnum, sqnum, 2000, 11'h000), 1, seq);
  seq++;
  sqnum++;
  check_sub_status();
  check_sub_events();
endtask

task automatic test_sub_nested_header();
  logic [15:0] seq;
  logic [31:0] sqnum;
  seq   = 16'h0600;
  sqnum = 0;

  // allData element 0 is a structure of one byte that holds only an
  // identifier, so the length octet of that element lies outside it
  sub_config_nested(8'hAB);
  sub_fault_between("nest_good", "nest_hdr_out", 1, 30, sqnum, seq);
  sub_fault_between("nest_good", "nest_hdr_out_short", 1, 30, sqnum, seq);

  // the PDU ends on the first FCS byte; the frame goes without RCT so that
  // the FCS follows the PDU
  sub_fault_between("nest_good", "nest_pdu_into_fcs", 0, 30, sqnum, seq);
  check(model.supervision.counted("CNT_MALFORMED") == 2
        && model.supervision.counted("CNT_CUTOFF") == 1,
        "stimulus: the model's outcomes differ from the outcome table");

  // the dataset tag 0x87 or 0x88 selects a one-byte primitive element of
  // the PDU in sub_base, and the nested structure in nest_in_87 or nest_in_88
  sub_config_nested(8'h87);
  sqnum = 0;
  sub_fault_between("nest_in_87", "sub_base", 1, 31, sqnum, seq);
  sub_config_nested(8'h88);
  sqnum = 0;
  sub_fault_between("nest_in_88", "sub_base", 1, 32, sqnum, seq);
  check(model.supervision.counted("CNT_MALFORMED") == 4
        && model.supervision.counted("CNT_CUTOFF") == 1 && model.supervision.commits == 10,
        "stimulus: the model's outcomes differ from the outcome table");
  drain();
  check_sub_status();
  check_sub_events();
  check_sub_counters();
endtask
