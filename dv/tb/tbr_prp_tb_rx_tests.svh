// =============================================================================
// tbr_prp_tb_rx_tests.svh : top-level tests of the receive path
// =============================================================================

// ===========================================================================
// Frames of the tests
// ===========================================================================

localparam logic [47:0] HOST_MAC = 48'h02_00_00_00_00_10;
localparam logic [47:0] EXPRESS_MAC = 48'h02_00_00_00_00_E0;
localparam logic [47:0] DROP_MAC = 48'h02_00_00_00_00_D0;

function automatic logic [47:0] node_mac(int node);
  return 48'h02_5E_00_00_00_00 | 48'(node);
endfunction

function automatic logic [3:0] lan_of(int port);
  return port == 0 ? 4'hA : 4'hB;
endfunction

// PRP frame of 'size' bytes with FCS; the payload carries node and sequence
// so that every frame of a test is distinct
function automatic bytes_t prp_frame(int node, logic [15:0] seq, int port, int size = 64,
                                     logic [47:0] destination = HOST_MAC);
  bytes_t frame;
  frame = ethernet(destination, node_mac(node), 16'h0800, size - 24, 8'(seq));
  put16(frame, 14, 16'(node));
  put16(frame, 16, seq);
  return append_fcs(add_rct(frame, seq, lan_of(port)));
endfunction

function automatic bytes_t plain_frame(int node, int ordinal, int size = 64,
                                       logic [47:0] destination = HOST_MAC);
  bytes_t frame;
  frame = ethernet(destination, node_mac(node), 16'h0800, size - 18, 8'(ordinal));
  put16(frame, 14, 16'(node));
  put16(frame, 16, 16'(ordinal));
  return append_fcs(frame);
endfunction

task automatic wait_item_done(gmii_rx_item item, real timeout_ns = 100000.0);
  realtime limit;
  limit = $realtime + timeout_ns;
  while (!item.done) begin
    @(posedge core_clk);
    if ($realtime > limit) $fatal(1, "frame %0d on port %0d never finished", item.id, item.port);
  end
endtask

// both copies of one PRP frame, port B starting 'skew_ns' after port A
task automatic send_pair(int node, logic [15:0] seq, int size, real skew_ns,
                         output gmii_rx_item item_a, output gmii_rx_item item_b);
  realtime start;
  start             = $realtime + 20.0;
  item_a            = new();
  item_a.data       = prp_frame(node, seq, 0, size);
  item_a.tag        = $sformatf("node %0d seq %0d", node, seq);
  item_b            = new();
  item_b.data       = prp_frame(node, seq, 1, size);
  item_b.tag        = item_a.tag;
  item_a.not_before = skew_ns < 0 ? start - skew_ns : start;
  item_b.not_before = skew_ns < 0 ? start : start + skew_ns;
  rx_driver[0].push(item_a);
  rx_driver[1].push(item_b);
endtask

// ===========================================================================
// Smoke: every case frame on both ports
// ===========================================================================

task automatic test_rx_smoke();
  foreach (cases.names[index]) begin
    string  name;
    bytes_t frame;
    name = cases.names[index];
    if (name.substr(0, 4) == "macs_") continue;
    frame = cases.get(name);
    check(fcs_ok(frame) || name == "plain_oversize", $sformatf(
          "case %s: testbench CRC differs from the generator's FCS", name));
    void'(rx_driver[0].queue_frame(frame, 7, 12, name));
    void'(rx_driver[1].queue_frame(retag_lan(frame, 1), 7, 12, name));
  end
  drain();
endtask

// the port B copy of a case frame carries LanId B
function automatic bytes_t retag_lan(bytes_t frame, int port);
  logic [15:0] seq;
  logic [ 3:0] lan_id;
  if (!model.is_prp(frame, seq, lan_id)) return frame;
  return retag(frame, seq, lan_of(port));
endfunction

// ===========================================================================
// Line rate on both ports, minimum and maximum frames
// ===========================================================================

task automatic test_rx_line_rate();
  int frames;

  // minimum frames back to back: PRP pairs from 16 nodes and plain frames
  frames = 240;
  for (int index = 0; index < frames; index++) begin
    int node;
    node = index % 16;
    if (index % 6 == 5) begin
      void'(rx_driver[0].queue_frame(plain_frame(100, index, 64), 7, 12, "plain min"));
      void'(rx_driver[1].queue_frame(plain_frame(101, index, 64), 7, 12, "plain min"));
    end else begin
      void'(rx_driver[0].queue_frame(prp_frame(node, 16'(index / 16), 0, 64), 7, 12, "prp min"));
      void'(rx_driver[1].queue_frame(prp_frame(node, 16'(index / 16), 1, 64), 7, 12, "prp min"));
    end
  end
  drain();

  // maximum frames while the host reads with backpressure
  host_sink.ready_percent = 60;
  for (int index = 0; index < 24; index++) begin
    if (index % 4 == 3) begin
      void'(rx_driver[0].queue_frame(plain_frame(102, index, 1536), 7, 12, "plain max"));
      void'(rx_driver[1].queue_frame(plain_frame(103, index, 1536), 7, 12, "plain max"));
    end else begin
      void'(rx_driver[0].queue_frame(prp_frame(20, 16'(index), 0, 1536), 7, 12, "prp max"));
      void'(rx_driver[1].queue_frame(prp_frame(20, 16'(index), 1, 1536), 7, 12, "prp max"));
    end
  end
  drain();

  // minimum frames with a one-byte preamble and the minimum gap
  host_sink.ready_percent = 80;
  for (int index = 0; index < 64; index++) begin
    void'(rx_driver[0].queue_frame(prp_frame(30, 16'(index), 0, 64), 1, 12, "prp min short"));
    void'(rx_driver[1].queue_frame(prp_frame(30, 16'(index), 1, 64), 1, 12, "prp min short"));
  end
  drain();
endtask

// ===========================================================================
// The same PRP frame on both ports with skews of 0 to 8 core cycles
// ===========================================================================

task automatic test_rx_prp_skew();
  int                 hits    [int];
  int                 pairs;
  int                 missing;
  gmii_rx_item        item_a;
  gmii_rx_item        item_b;
  logic        [15:0] seq     [8];

  foreach (seq[index]) seq[index] = 16'(rng.range(0, 65535));
  pairs = 0;
  do begin
    int  node;
    real target;
    int  bin;
    node   = pairs % 8;
    target = real'(rng.range(-90, 90)) / 10.0 * CORE_PERIOD_NS;
    send_pair(node, seq[node], 64, target, item_a, item_b);
    seq[node]++;
    wait_item_done(item_a);
    wait_item_done(item_b);
    bin = int'((item_b.t_end - item_a.t_end) / CORE_PERIOD_NS);
    if (bin >= -8 && bin <= 8) begin
      if (hits.exists(bin)) hits[bin]++;
      else hits[bin] = 1;
    end
    pairs++;
    missing = 0;
    for (int skew = -8; skew <= 8; skew++) if (!hits.exists(skew) || hits[skew] < 4) missing++;
    wait_ns(real'(rng.range(300, 900)));
  end while (missing > 0 && pairs < 3000);

  for (int skew = -8; skew <= 8; skew++) begin
    $display("skew %0d core cycles: %0d pairs", skew, hits.exists(skew) ? hits[skew] : 0);
  end
  check(missing == 0, $sformatf("%0d skew bins of -8 to 8 core cycles not covered", missing));
  drain();
endtask

// ===========================================================================
// One ring held above its headroom with PRP traffic on both ports
// ===========================================================================

task automatic test_rx_headroom();
  gmii_rx_item        item_a;
  gmii_rx_item        item_b;
  logic        [31:0] status;

  cls_write_entry(CLS_TABLE_CLASS, 3, {EXPRESS_MAC, 64'h0}, {48'hFFFF_FFFF_FFFF, 64'h0}, 1, 1, 1,
                  3'd5);
  host_sink.hold  = 1;
  model.host_held = 1;
  wait_ns(100.0);

  // ring A above the headroom with plain frames of port A alone, then the
  // threshold lowered below its fill
  for (int index = 0; index < 3; index++) begin
    void'(rx_driver[0].queue_frame(plain_frame(40, index, 1536), 7, 12, "fill"));
  end
  wait_rx_idle();
  wait_ns(500.0);
  set_headroom(1000);
  reg_read("RING_STATUS_A", status);
  check(status[12:0] == model.ring_words[0], $sformatf(
        "ring A fill %0d, model %0d", status[12:0], model.ring_words[0]));
  check(status[24:16] == model.ring_frames[0], $sformatf(
        "ring A frames %0d, model %0d", status[24:16], model.ring_frames[0]));

  // PRP pairs: the dropped A copy leaves the table alone, so B is accepted
  for (int index = 0; index < 6; index++) begin
    send_pair(41, 16'(100 + index), 64 + 100 * index, 1000.0, item_a, item_b);
    wait_item_done(item_b);
  end
  for (int index = 0; index < 6; index++) begin
    send_pair(42, 16'(200 + index), 64 + 100 * index, -1000.0, item_a, item_b);
    wait_item_done(item_a);
  end
  for (int index = 0; index < 6; index++) begin
    send_pair(43, 16'(300 + index), 64, 0.0, item_a, item_b);
    wait_item_done(item_a);
    wait_item_done(item_b);
  end
  check(model.counted("HOST_DROP_HEADROOM", 0) == 18, $sformatf(
        "stimulus: %0d A copies above headroom, 18 sent", model.counted("HOST_DROP_HEADROOM", 0)));

  // express frames are kept above the headroom until the ring is full
  for (int index = 0; index < 12; index++) begin
    void'(rx_driver[0].queue_frame(plain_frame(44, index, 1536, EXPRESS_MAC), 7, 12, "express"));
  end
  wait_rx_idle();
  wait_ns(500.0);
  check(model.counted("HOST_DROP_ROOM", 0) > 0, "stimulus: ring A never filled");
  reg_read("RING_STATUS_A", status);
  check(status[12:0] == model.ring_words[0], $sformatf(
        "ring A fill %0d, model %0d", status[12:0], model.ring_words[0]));
  reg_read("RING_STATUS_B", status);
  check(status[12:0] == model.ring_words[1], $sformatf(
        "ring B fill %0d, model %0d", status[12:0], model.ring_words[1]));
  reg_read("IRQ_STATUS", status);
  check(status[1:0] == 2'b11, $sformatf("IRQ_STATUS %08x, RX_AVAIL and RX_DROP expected", status));

  // release the host and read everything back
  host_sink.hold  = 0;
  model.host_held = 0;
  drain();
  reg_read("RING_STATUS_A", status);
  check(status == 0, $sformatf("RING_STATUS_A %08x after the drain", status));
  reg_write("IRQ_STATUS", 32'h2);
  reg_read("IRQ_STATUS", status);
  check(status[1:0] == 2'b00, $sformatf("IRQ_STATUS %08x after clearing RX_DROP", status));
endtask

// ===========================================================================
// Sequence wrap
// ===========================================================================

task automatic test_rx_seq_wrap();
  gmii_rx_item item_a;
  gmii_rx_item item_b;

  // both LANs through the wrap, with the skew changing side
  for (int index = 0; index < 140; index++) begin
    logic [15:0] seq;
    seq = 16'(65536 - 70 + index);
    send_pair(50, seq, 64, (index % 2) ? 900.0 : -900.0, item_a, item_b);
    wait_item_done(item_a);
    wait_item_done(item_b);
  end

  // one LAN ahead by 40 frames across the wrap
  for (int index = 0; index < 120; index++) begin
    logic [15:0] seq;
    seq = 16'(65536 - 60 + index);
    void'(rx_driver[0].queue_frame(prp_frame(51, seq, 0, 64), 7, 12, "ahead"));
    if (index >= 40) begin
      void'(rx_driver[1].queue_frame(prp_frame(51, 16'(seq - 40), 1, 64), 7, 12, "behind"));
    end
  end
  drain();
endtask

// ===========================================================================
// One LAN returning from an outage with a backlog
// ===========================================================================

task automatic test_rx_backlog();
  // LAN A alone carries sequences 0 to 299 while LAN B is out
  for (int index = 0; index < 300; index++) begin
    void'(rx_driver[0].queue_frame(prp_frame(60, 16'(index), 0, 64), 7, 12, "A alone"));
  end
  wait_rx_idle();

  // LAN B returns and delivers its backlog of 150 to 299, oldest first: the
  // old part is out of window and reaches the host, the recent part is
  // discarded, and none of it moves the window back
  for (int index = 150; index < 300; index++) begin
    void'(rx_driver[1].queue_frame(prp_frame(60, 16'(index), 1, 64), 7, 12, "B backlog"));
  end
  wait_rx_idle();

  // normal operation resumes on both LANs
  for (int index = 300; index < 340; index++) begin
    void'(rx_driver[0].queue_frame(prp_frame(60, 16'(index), 0, 64), 7, 40, "A"));
    void'(rx_driver[1].queue_frame(prp_frame(60, 16'(index), 1, 64), 7, 40, "B"));
  end
  drain();
  check(model.counted("HOST_PRP", 1) > 0 && model.counted("DD_DISCARD", 1) > 0,
        "stimulus: the backlog gave no delivered and no discarded copy");

  // with duplicate discard disabled both copies reach the host and the table
  // is left alone, so the node continues where it was once enabled again
  reg_write("DD.CTRL", 0);
  model.dd_enable = 0;
  for (int index = 340; index < 350; index++) begin
    void'(rx_driver[0].queue_frame(prp_frame(60, 16'(index), 0, 64), 7, 40, "A"));
    void'(rx_driver[1].queue_frame(prp_frame(60, 16'(index), 1, 64), 7, 40, "B"));
  end
  wait_rx_idle();
  wait_ns(500.0);
  reg_write("DD.CTRL", 1);
  model.dd_enable = 1;
  for (int index = 330; index < 360; index++) begin
    void'(rx_driver[0].queue_frame(prp_frame(60, 16'(index), 0, 64), 7, 40, "A"));
    void'(rx_driver[1].queue_frame(prp_frame(60, 16'(index), 1, 64), 7, 40, "B"));
  end
  drain();
endtask

// ===========================================================================
// Errors: CRC, RX_ER, runts, oversize, aborts and ignored bursts
// ===========================================================================

task automatic send_one(int port, gmii_rx_item item);
  rx_driver[port].push(item);
  wait_item_done(item);
endtask

function automatic gmii_rx_item make_item(bytes_t data, string tag, int preamble = 7);
  gmii_rx_item item;
  item          = new();
  item.data     = data;
  item.tag      = tag;
  item.preamble = preamble;
  return item;
endfunction

task automatic test_rx_errors();
  gmii_rx_item item;
  bytes_t      frame;

  for (int port = 0; port < 2; port++) begin
    int ordinal;
    ordinal = 1000 * port;

    send_one(port, make_item(plain_frame(70, ordinal++), "good"));

    // CRC error in the payload and in the FCS
    frame = plain_frame(70, ordinal++, 200);
    frame[100] ^= 8'h10;
    send_one(port, make_item(frame, "crc payload"));
    frame = plain_frame(70, ordinal++, 64);
    frame[63] ^= 8'h80;
    send_one(port, make_item(frame, "crc fcs"));

    // RX_ER on a payload byte and on the last FCS byte
    item       = make_item(plain_frame(70, ordinal++, 300), "rx_er payload");
    item.er_at = 40;
    send_one(port, item);
    item       = make_item(plain_frame(70, ordinal++, 64), "rx_er fcs");
    item.er_at = 63;
    send_one(port, item);

    // runts with a good FCS, and short bursts
    send_one(port, make_item(plain_frame(70, ordinal++, 63), "runt 63"));
    send_one(port, make_item(append_fcs(strip(plain_frame(70, ordinal++, 64), 44)), "runt 24"));
    for (int size = 1; size <= 6; size++) begin
      bytes_t data;
      for (int index = 0; index < size; index++) data.push_back(8'(index + 1));
      send_one(port, make_item(data, $sformatf("runt %0d", size)));
    end

    // oversize frames are cut at 1,536 bytes
    send_one(port, make_item(plain_frame(70, ordinal++, 1537), "oversize 1537"));
    send_one(port, make_item(plain_frame(70, ordinal++, 2000), "oversize 2000"));
    send_one(port, make_item(prp_frame(71, 16'(7 + port), port, 1600), "oversize prp"));
    send_one(port, make_item(plain_frame(70, ordinal++, 1536), "largest good"));

    // bursts the port ignores
    item = make_item(plain_frame(70, ordinal++), "SFD only");
    item.data.delete();
    send_one(port, item);
    item              = make_item(plain_frame(70, ordinal++), "bad preamble");
    item.bad_preamble = 1;
    send_one(port, item);
    item             = make_item(plain_frame(70, ordinal++), "rx_er in preamble");
    item.er_preamble = 1;
    send_one(port, item);

    // every preamble length, none included
    for (int length = 0; length <= 15; length++) begin
      send_one(port, make_item(plain_frame(70, ordinal++, 64 + length), "preamble", length));
    end

    // a PRP copy with a CRC error touches no table, so the good copy of the
    // other port is accepted
    frame = prp_frame(72, 16'(20 + port), port, 128);
    frame[40] ^= 8'h01;
    send_one(port, make_item(frame, "prp crc"));
    send_one(1 - port, make_item(prp_frame(72, 16'(20 + port), 1 - port, 128), "prp good twin"));

    // a receive reset aborts a long frame in the middle
    item = make_item(plain_frame(70, ordinal++, 1200), "aborted");
    rx_driver[port].push(item);
    while (!(item.started && item.t_sfd > 0.0)) @(posedge core_clk);
    wait_ns(8.0 * 300.0);
    rx_reset(port, 3);
    wait_item_done(item);
    wait_ns(1500.0);
    send_one(port, make_item(plain_frame(70, ordinal++, 64), "after abort"));
  end
  drain();
endtask

// ===========================================================================
// Reset of each domain alone, in mid-frame, long and short
// ===========================================================================

// long frames on both ports; the reset falls into their middle and its guard
// time ends before the next frame starts
task automatic traffic_around_reset(int ordinal, output gmii_rx_item item_a,
                                    output gmii_rx_item item_b);
  item_a = make_item(plain_frame(80, ordinal, 1500), "long A");
  item_b = make_item(plain_frame(81, ordinal, 1500), "long B");
  rx_driver[0].push(item_a);
  rx_driver[1].push(item_b);
  while (!(item_a.t_sfd > 0.0 && item_b.t_sfd > 0.0)) @(posedge core_clk);
  wait_ns(3000.0);
endtask

task automatic test_rx_resets();
  gmii_rx_item item_a;
  gmii_rx_item item_b;
  int          ordinal;
  int          lengths [3] = '{1, 2, 17};

  ordinal = 0;
  cls_write_entry(CLS_TABLE_CLASS, 0, {EXPRESS_MAC, 64'h0}, {48'hFFFF_FFFF_FFFF, 64'h0}, 1, 1, 1);

  // receive resets of each port alone; the other port is not disturbed
  for (int port = 0; port < 2; port++) begin
    foreach (lengths[index]) begin
      traffic_around_reset(ordinal++, item_a, item_b);
      rx_reset(port, lengths[index]);
      wait_item_done(item_a);
      wait_item_done(item_b);
      wait_ns(1500.0);
      for (int frame = 0; frame < 4; frame++) begin
        void'(rx_driver[0].queue_frame(prp_frame(82, 16'(ordinal * 8 + frame), 0, 100), 7, 12));
        void'(rx_driver[1].queue_frame(prp_frame(82, 16'(ordinal * 8 + frame), 1, 100), 7, 12));
      end
      drain();
    end
  end

  // transmit resets leave the receive path alone
  for (int port = 0; port < 2; port++) begin
    traffic_around_reset(ordinal++, item_a, item_b);
    tx_reset(port, 1 + 5 * port);
    drain();
  end

  // core resets in mid-frame, with the host reading; everything is lost and
  // the block restarts from its reset state
  check_counters();
  foreach (lengths[index]) begin
    host_sink.ready_percent = 50;
    traffic_around_reset(ordinal++, item_a, item_b);
    core_reset(lengths[index]);
    wait_item_done(item_a);
    wait_item_done(item_b);
    wait_ns(1500.0);
    check_counters();
    reg_expect("RX_HEADROOM", 32'h0000_0C80);
    for (int frame = 0; frame < 6; frame++) begin
      void'(rx_driver[0].queue_frame(prp_frame(83, 16'(frame), 0, 64 + frame), 7, 12));
      void'(rx_driver[1].queue_frame(prp_frame(83, 16'(frame), 1, 64 + frame), 7, 12));
      void'(rx_driver[0].queue_frame(plain_frame(84, frame, 64, EXPRESS_MAC), 7, 12));
    end
    drain();
  end
endtask

// ===========================================================================
// Random traffic
// ===========================================================================

task automatic random_class_entries();
  int entries;
  entries = rng.range(2, 8);
  for (int index = 0; index < entries; index++) begin
    logic [111:0] key;
    logic [111:0] mask;
    int           kind;
    kind = rng.range(0, 3);
    case (kind)
      0: begin
        key  = {node_mac(rng.range(0, 3)) | 48'h0100_0000_0000, 64'h0};
        mask = {48'hFFFF_FFFF_FFFF, 64'h0};
      end
      1: begin
        key  = {48'h0, 1'b1, 12'(rng.range(1, 7)), 3'h0, 48'h0};
        mask = {48'h0, 1'b1, 12'hFFF, 3'h0, 48'h0};
      end
      2: begin
        key  = {48'h0, 1'b0, 15'h0, 16'h88B8, 32'h0};
        mask = {48'h0, 1'b0, 15'h0, 16'hFFFF, 32'h0};
      end
      default: begin
        key  = {48'h0, 16'h0, 16'h0800, 16'(rng.range(0, 7)), 16'h0};
        mask = {48'h0, 16'h0, 16'hFFFF, 16'hFFF8, 16'h0};
      end
    endcase
    cls_write_entry(CLS_TABLE_CLASS, rng.range(0, 63), key, mask, rng.chance(90), rng.chance(85),
                    rng.chance(30), 3'(rng.range(0, 7)));
  end
  for (int index = 0; index < 4; index++) begin
    cls_write_entry(CLS_TABLE_SUB, rng.range(0, 127), {48'h0, 16'h0, 16'h88B8, 16'(index + 1), 16'h0
                    }, {48'h0, 16'h0, 16'hFFFF, 16'hFFFF, 16'h0}, 1);
  end
endtask

function automatic bytes_t random_frame(int node, logic [15:0] seq, int port, bit prp);
  bytes_t frame;
  int     size;
  int     kind;
  kind = rng.range(0, 9);
  size = rng.chance(20) ? rng.range(1000, 1536) : rng.range(64, 300);
  if (kind == 0 && cases.has("goose")) begin
    frame     = strip(cases.get("goose"), 4);
    frame[20] = 8'(seq);
    put48(frame, 6, node_mac(node));
  end else if (kind == 1) begin
    frame =
        ethernet(node_mac(node) | 48'h0100_0000_0000, node_mac(node), 16'h8100, size - 28, 8'(seq));
    put16(frame, 14, {3'(rng.range(0, 7)), 1'b0, 12'(rng.range(1, 9))});
    put16(frame, 16, 16'h0800);
    put16(frame, 18, seq);
  end else begin
    frame = ethernet(HOST_MAC, node_mac(node), rng.chance(20) ? 16'h88B8 : 16'h0800, size - 24,
                     8'(seq));
    put16(frame, 14, 16'(node));
    put16(frame, 16, seq);
  end
  if (prp) return append_fcs(add_rct(frame, seq, lan_of(port)));
  while (frame.size() < 60) frame.push_back(8'h00);
  return append_fcs(frame);
endfunction

task automatic test_rx_random();
  int          frames;
  logic [15:0] seq     [32];
  int          ordinal;

  random_class_entries();
  host_sink.ready_percent = rng.range(30, 100);
  foreach (seq[index]) seq[index] = 16'(rng.range(0, 65535));
  frames  = 0;
  ordinal = 0;
  while (frames < 400) begin
    int          node;
    int          kind;
    gmii_rx_item item_a;
    gmii_rx_item item_b;
    node = rng.range(0, 31);
    kind = rng.range(0, 9);
    if (kind <= 5) begin
      // both copies of one PRP frame, skewed either way
      bytes_t  frame;
      realtime start;
      real     skew;
      frame = random_frame(node, seq[node], 0, 0);
      start = $realtime + 10.0;
      skew = rng.chance(50) ? real'(rng.range(-30, 30)) : real'(rng.range(-3000, 3000));
      item_a =
          make_item(append_fcs(add_rct(strip(frame, 4), seq[node], 4'hA)), "pair", rng.range(1, 9));
      item_b =
          make_item(append_fcs(add_rct(strip(frame, 4), seq[node], 4'hB)), "pair", rng.range(1, 9));
      item_a.ifg = rng.range(12, 40);
      item_b.ifg = rng.range(12, 40);
      item_a.not_before = skew < 0 ? start - skew : start;
      item_b.not_before = skew < 0 ? start : start + skew;
      rx_driver[0].push(item_a);
      rx_driver[1].push(item_b);
      seq[node] += 16'(rng.chance(90) ? 1 : rng.range(2, 100));
      frames += 2;
    end else if (kind <= 7) begin
      // a frame on one port only, PRP or plain
      int port;
      port = rng.range(0, 1);
      rx_driver[port].push(
          make_item(random_frame(node, seq[node], port, kind == 6), "single", rng.range(1, 9)));
      if (kind == 6) seq[node]++;
      frames++;
    end else begin
      // an error frame
      int     port;
      bytes_t frame;
      port   = rng.range(0, 1);
      frame  = random_frame(node, 16'(ordinal++), port, 0);
      item_a = make_item(frame, "error");
      if (rng.chance(50)) item_a.data[rng.range(14, frame.size()-1)] ^= 8'h04;
      else item_a.er_at = rng.range(0, frame.size() - 1);
      rx_driver[port].push(item_a);
      frames++;
    end
    // keep the queues short so that skews stay what they were drawn as
    while (rx_driver[0].pending.size() > 2 || rx_driver[1].pending.size() > 2) begin
      @(posedge core_clk);
    end
  end
  drain();
endtask

// ===========================================================================
// Ingress stamp accuracy
// ===========================================================================

task automatic test_rx_stamp();
  int          delays            [3] = '{0, 37, 1000};
  logic [31:0] value;
  logic [31:0] seconds;
  real         error_ns;
  real         worst_register_ns;

  scoreboard.stamp_tolerance_ns = 4.0;
  set_ptp_time(32'h6543_2100, 30'd999_990_000);
  worst_register_ns = 0.0;
  foreach (delays[step]) begin
    set_phy_delay(0, delays[step]);
    set_phy_delay(1, delays[step] + 3);
    for (int index = 0; index < 150; index++) begin
      gmii_rx_item item_a;
      gmii_rx_item item_b;
      item_a = make_item(plain_frame(90, index, rng.range(64, 120)), "stamp", rng.range(1, 12));
      item_b = make_item(plain_frame(91, index, rng.range(64, 120)), "stamp", rng.range(1, 12));
      item_a.ifg = rng.range(12, 30);
      item_b.ifg = rng.range(12, 30);
      item_a.not_before = $realtime + rng.uniform() * 20.0;
      item_b.not_before = $realtime + rng.uniform() * 20.0;
      rx_driver[0].push(item_a);
      rx_driver[1].push(item_b);
      wait_item_done(item_a);
      wait_item_done(item_b);

      // the last good frame's stamp in the registers, every tenth frame
      if (index % 10 == 9) begin
        wait_ns(200.0);
        for (int port = 0; port < 2; port++) begin
          gmii_rx_item item;
          longint      stamp;
          item = port == 0 ? item_a : item_b;
          reg_read(port == 0 ? "TS_A_NS" : "TS_B_NS", value);
          reg_read(port == 0 ? "TS_A_SEC_LO" : "TS_B_SEC_LO", seconds);
          check(value[31], "time stamp register not valid after a good frame");
          stamp    = longint'(seconds) * 64'd1_000_000_000 + longint'(value[29:0]);
          error_ns = real'(stamp - model.clock.ptp_offset_ns) - model.stamp_of(item);
          if ((error_ns < 0 ? -error_ns : error_ns) > worst_register_ns) begin
            worst_register_ns = error_ns < 0 ? -error_ns : error_ns;
          end
          check(error_ns <= 4.0 && error_ns >= -4.0, $sformatf(
                "TS register of port %0d off by %0.3f ns", port, error_ns));
        end
      end
    end
    drain();
  end
  $display("stamps checked %0d, mean error %0.3f ns", scoreboard.stamps_checked,
           scoreboard.stamp_error_sum_ns / real'(scoreboard.stamps_checked));
  $display(
      "MEASURE rx_stamp_error_ns %0.3f ns (target 4)",
      scoreboard.worst_stamp_error_ns > worst_register_ns ? scoreboard.worst_stamp_error_ns : worst_register_ns);
  check(scoreboard.worst_stamp_error_ns <= 4.0 && worst_register_ns <= 4.0,
        "ingress stamp error above 4 ns");
endtask

// ===========================================================================
// A random population of 1,024 nodes
// ===========================================================================

// Every node sends three sequence numbers on both LANs, and then its first
// one again on one LAN. The late copy is a duplicate only if the node kept
// its place in the table through the whole population.
task automatic send_population(logic [47:0] macs[$], logic [15:0] first_seq[$], int round,
                               int lans);
  foreach (macs[index]) begin
    bytes_t        frame;
    logic   [15:0] seq;
    seq   = first_seq[index] + 16'(round);
    frame = ethernet(HOST_MAC, macs[index], 16'h0800, 40, 8'(index));
    put16(frame, 14, 16'(index));
    put16(frame, 16, seq);
    if (lans[0]) begin
      void'(rx_driver[0].queue_frame(append_fcs(add_rct(frame, seq, 4'hA)), 7, 12, "population"));
    end
    if (lans[1]) begin
      void'(rx_driver[1].queue_frame(append_fcs(add_rct(frame, seq, 4'hB)), 7, 12, "population"));
    end
    while (rx_driver[0].pending.size() > 8 || rx_driver[1].pending.size() > 8) begin
      @(posedge core_clk);
    end
  end
endtask

task automatic test_rx_dd_population();
  logic [47:0] macs     [$];
  logic [15:0] first_seq[$];
  bit          used     [logic [47:0]];

  while (macs.size() < 1024) begin
    logic [47:0] mac;
    mac     = {rng.next32(), 16'(rng.next32())};
    mac[40] = 1'b0;
    if (used.exists(mac)) continue;
    used[mac] = 1;
    macs.push_back(mac);
    first_seq.push_back(16'(rng.next32()));
  end
  host_sink.ready_percent = 90;
  for (int round = 0; round < 3; round++) send_population(macs, first_seq, round, 3);
  wait_rx_idle();
  send_population(macs, first_seq, 0, 1);
  drain();
  check(model.counted("DD_DISCARD", 0) + model.counted("DD_DISCARD", 1) >= 4 * 1024 - 64,
        "stimulus: fewer duplicates than the population sends");

  // all 1,024 nodes hold a place at once: each was new once, none found the
  // table full, and every second copy and every late copy was a duplicate
  $display("population: new %0d, full %0d, duplicates %0d, stash %0d", model.counted("NODE_NEW", -1
           ), model.counted("TABLE_FULL", -1), model.counted("DUPLICATE", -1), model.stash_used());
  check(model.counted("NODE_NEW", -1) == 1024 && model.counted("TABLE_FULL", -1) == 0
        && model.counted("DUPLICATE", -1) == 4 * 1024,
        "stimulus: the population did not hold 1,024 nodes with every duplicate discarded");
endtask

// ===========================================================================
// Colliding MACs
// ===========================================================================

function automatic logic [47:0] case_mac(string name, int index);
  return get48(cases.get(name), 6 * index);
endfunction

// one PRP frame of a MAC on both LANs, port B 'skew_ns' later
task automatic send_node_pair(logic [47:0] mac, logic [15:0] seq, real skew_ns,
                              logic [3:0] lan_a = 4'hA, logic [3:0] lan_b = 4'hB);
  bytes_t      frame;
  gmii_rx_item item_a;
  gmii_rx_item item_b;
  realtime     start;
  frame = ethernet(HOST_MAC, mac, 16'h0800, 40, 8'(seq));
  put16(frame, 14, mac[15:0]);
  put16(frame, 16, seq);
  start             = $realtime + 10.0;
  item_a            = make_item(append_fcs(add_rct(frame, seq, lan_a)), "node A");
  item_b            = make_item(append_fcs(add_rct(frame, seq, lan_b)), "node B");
  item_a.not_before = skew_ns < 0 ? start - skew_ns : start;
  item_b.not_before = skew_ns < 0 ? start : start + skew_ns;
  rx_driver[0].push(item_a);
  rx_driver[1].push(item_b);
  wait_item_done(item_a);
  wait_item_done(item_b);
endtask

task automatic send_group(string name, int count, logic [15:0] seq, real skew_ns);
  for (int index = 0; index < count; index++) begin
    send_node_pair(case_mac(name, index), seq, skew_ns);
  end
endtask

task automatic test_rx_dd_collide();
  int aged;
  int set0_count;
  int both_count;
  set0_count = cases.get("macs_set0").size() / 6;
  both_count = cases.get("macs_both").size() / 6;

  // the hash of the specification against the generator's
  for (int index = 0; index < set0_count; index++) begin
    check(mac_hash(case_mac("macs_set0", index), 8'h07) == cases.get_meta("macs_set0", "h0"),
          "H0 of a colliding MAC differs from the generator's");
  end
  for (int index = 0; index < both_count; index++) begin
    check(mac_hash(case_mac("macs_both", index), 8'h07) == cases.get_meta("macs_both", "h0"
          ) && mac_hash(case_mac("macs_both", index), 8'h1D) == cases.get_meta("macs_both", "h1"),
          "H0 or H1 of a colliding MAC differs from the generator's");
  end
  check(mac_hash(48'h0000_0000_0001, 8'h07) == 8'h07 && mac_hash(48'h0000_0000_0001, 8'h1D
        ) == 8'h1D, "hash of 00:00:00:00:00:01 differs from the specification's example");

  // eight MACs in one set of bank 0: all keep their place, so every late
  // copy of the first round is still a duplicate
  for (int round = 0; round < 3; round++)
    send_group("macs_set0", set0_count, 16'(100 + round), 0.0);
  for (int index = 0; index < set0_count; index++) begin
    rx_driver[0].push(make_item(prp_frame_of(case_mac("macs_set0", index), 100, 0), "late"));
  end
  wait_rx_idle();

  // 26 MACs in one set of each bank: four ways in each, 16 in the stash,
  // and the last two find the table full, so both of their copies pass
  for (int round = 0; round < 2; round++) begin
    send_group("macs_both", both_count, 16'(500 + round), round == 0 ? 300.0 : -300.0);
  end
  drain();
  check(model.counted("TABLE_FULL", -1) > 0, "stimulus: the table never became full");
  check_counters();

  // wrong LanId on both ports is counted and still decided per port
  send_node_pair(case_mac("macs_set0", 0), 16'd103, 0.0, 4'hB, 4'hA);
  send_node_pair(case_mac("macs_set0", 1), 16'd103, 500.0, 4'hC, 4'hB);

  // everything expires after 1 ms and the sweep frees the table
  set_forget(1);
  wait_ns(3_000_000.0);
  aged = model.sweep_all(16'(model.clock.mono_ms_at($realtime)));
  check(aged > 0, "stimulus: nothing expired");
  reg_expect("DD.STASH_USED", 0);
  reg_expect("DD.AGED_OUT", aged);

  // the group fills the table again from empty
  send_group("macs_both", both_count, 16'd900, 0.0);
  drain();
endtask

function automatic bytes_t prp_frame_of(logic [47:0] mac, logic [15:0] seq, int port);
  bytes_t frame;
  frame = ethernet(HOST_MAC, mac, 16'h0800, 40, 8'(seq));
  put16(frame, 14, mac[15:0]);
  put16(frame, 16, seq);
  return append_fcs(add_rct(frame, seq, lan_of(port)));
endfunction

// ===========================================================================
// A node rebooting within and beyond the forget time
// ===========================================================================

// a run of sequence numbers on both LANs, port B 'lag' frames behind
task automatic node_stream(int node, int first, int count, int lag);
  for (int index = 0; index < count + lag; index++) begin
    if (index < count) begin
      void'(rx_driver[0].queue_frame(prp_frame(node, 16'(first + index), 0, 64), 7, 40, "A"));
    end
    if (index >= lag) begin
      void'(rx_driver[1].queue_frame(prp_frame(node, 16'(first + index - lag), 1, 64), 7, 40, "B"));
    end
  end
  wait_rx_idle();
endtask

task automatic test_rx_reboot();
  set_forget(1);

  // the node runs at sequence 5,000 on both LANs
  node_stream(400, 5000, 24, 0);
  node_stream(401, 7000, 24, 2);

  // reboot within the forget time: the new numbers open a trial window on
  // the leading LAN and the other LAN confirms it
  wait_ns(200_000.0);
  node_stream(400, 0, 24, 3);
  node_stream(401, 0, 24, 0);
  check(model.counted("OUT_OF_WINDOW", -1) > 0, "stimulus: no trial window was opened");

  // a one-LAN restart never confirms and never moves the window back
  node_stream(400, 30000, 6, 0);
  for (int index = 0; index < 6; index++) begin
    void'(rx_driver[0].queue_frame(prp_frame(400, 16'(100 + index), 0, 64), 7, 40, "A only"));
  end
  wait_rx_idle();
  node_stream(400, 30006, 6, 0);

  // reboot beyond the forget time: the entries have expired, so the restarted
  // node is new
  wait_ns(2_500_000.0);
  node_stream(400, 0, 24, 3);
  node_stream(401, 0, 24, 1);
  drain();
endtask
