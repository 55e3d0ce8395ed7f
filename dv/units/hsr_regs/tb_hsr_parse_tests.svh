// =============================================================================
// tb_hsr_parse_tests.svh : tests of the tbr_hsr_parse testbench
// =============================================================================

localparam logic [47:0] OWN_MAC = 48'h0200_5E10_2030;
localparam logic [47:0] BCAST = 48'hFFFF_FFFF_FFFF;
localparam logic [47:0] SUP_MAC_0 = 48'h0115_4E00_0100;
localparam logic [47:0] SUP_MAC_1 = 48'h0115_4E00_0101;
localparam logic [47:0] IP_MCAST = 48'h0100_5E00_0001;

// ===========================================================================
// Frames of each address class
// ===========================================================================

task automatic send_classes(int port);
  frame_t        f;
  logic   [47:0] other;
  other = random_unicast();

  for (int v = 0; v < 2; v++) begin
    bit vlan;
    vlan = v == 1;
    send(port, make_frame(OWN_MAC, other, 1'b1, vlan, 64 + 4 * v, "own unicast"));
    send(port, make_frame(other, random_unicast(), 1'b1, vlan, 100, "other unicast"));
    send(port, make_frame(BCAST, other, 1'b1, vlan, 70, "broadcast"));
    send(port, make_frame(SUP_MAC_0, other, 1'b1, vlan, 70, "filter hit"));
    send(port, make_frame(SUP_MAC_1, other, 1'b1, vlan, 70, "filter miss"));
    send(port, make_frame(IP_MCAST, other, 1'b0, vlan, 90, "untagged filter hit"));
    send(port, make_frame(OWN_MAC, other, 1'b0, vlan, 1500, "untagged own unicast"));
    send(port, make_frame(BCAST, OWN_MAC, 1'b1, vlan, 80, "own frame back"));
    send(port, make_frame(OWN_MAC, OWN_MAC, 1'b0, vlan, 80, "untagged own source"));

    f = make_frame(OWN_MAC, other, 1'b1, vlan, 200, "LSDU one too many");
    f.path_lsdu[11:0] += 12'd1;
    send(port, f);
    f = make_frame(SUP_MAC_0, other, 1'b1, vlan, 200, "LSDU without VLAN");
    f.path_lsdu[11:0] = 12'(200 - 18);
    send(port, f);
    f = make_frame(BCAST, other, 1'b1, vlan, 1536, "LSDU zero");
    f.path_lsdu[11:0] = '0;
    send(port, f);

    f = make_frame(OWN_MAC, other, 1'b1, vlan, 64, "CRC error");
    f.status.crc_err = 1'b1;
    send(port, f);
    f = make_frame(OWN_MAC, other, 1'b1, vlan, 16, "runt, one record cycle");
    f.status.runt = 1'b1;
    f.end_delay = 0;
    send(port, f);
    f           = make_frame(BCAST, other, 1'b1, vlan, 64, "both records in one cycle");
    f.end_delay = 0;
    f.gap       = 0;
    send(port, f);
    f = make_frame(OWN_MAC, other, 1'b1, vlan, 8, "abort");
    f.status.abort = 1'b1;
    f.end_delay    = 0;
    send(port, f);
  end
endtask

task automatic test_classes();
  // the reference hash against values of an outside CRC-32 implementation
  check(hash_of(SUP_MAC_0) == 6'd59, $sformatf("hash of %012h: %0d", SUP_MAC_0, hash_of(SUP_MAC_0)
        ));
  check(hash_of(SUP_MAC_1) == 6'd45, $sformatf("hash of %012h: %0d", SUP_MAC_1, hash_of(SUP_MAC_1)
        ));
  check(hash_of(IP_MCAST) == 6'd1, $sformatf("hash of %012h: %0d", IP_MCAST, hash_of(IP_MCAST)));
  check(hash_of(BCAST) == 6'd0, $sformatf("hash of broadcast: %0d", hash_of(BCAST)));

  // bits 59 and 1 are set; broadcast (bit 0) and bit 45 are clear
  cfg              = '0;
  cfg.own_mac      = OWN_MAC;
  cfg.mcast_filter = (64'd1 << 59) | (64'd1 << 1);
  cfg.fwd_enable   = 1'b1;
  cfg.port_enable  = 2'b11;
  send_classes(0);
  send_classes(1);
  wait_done();

  // a disabled port counts only received frames and sends none to the host
  cfg.port_enable = 2'b01;
  send_classes(0);
  send_classes(1);
  wait_done();
  cfg.port_enable = 2'b10;
  send_classes(0);
  wait_done();

  // a new own MAC and filter apply from the next header
  cfg.port_enable  = 2'b11;
  cfg.own_mac      = 48'h0200_0000_0001;
  cfg.mcast_filter = ~((64'd1 << 59) | (64'd1 << 1));
  send_classes(0);
  send_classes(1);
  wait_done();
  check(frames_checked == 7 * 32, $sformatf("%0d frames checked", frames_checked));
endtask

// ===========================================================================
// Random frames, settings changing while frames pass
// ===========================================================================

task automatic test_random();
  logic [47:0] pool   [6];
  int          frames;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 3000;

  cfg              = '0;
  cfg.own_mac      = OWN_MAC;
  cfg.mcast_filter = {$urandom, $urandom};
  cfg.fwd_enable   = 1'b1;
  cfg.port_enable  = 2'b11;
  cfg_churn        = 1'b1;
  pool             = '{OWN_MAC, BCAST, SUP_MAC_0, SUP_MAC_1, IP_MCAST, 48'h0200_0000_0001};

  for (int n = 0; n < frames; n++) begin
    for (int port = 0; port < PORT_N; port++) begin
      frame_t        f;
      logic   [47:0] dst;
      logic   [47:0] src;
      int            pick;
      pick = rand_range(0, 9);
      dst = (pick < 6) ? pool[pick] : (pick < 8) ? random_group() : random_unicast();
      src = (rand_range(0, 9) == 0) ? pool[rand_range(0, 5)] : random_unicast();
      f = make_frame(dst, src, rand_range(0, 9) < 7, rand_range(0, 9) < 3, rand_range(14, 1536),
                     "random");
      if (rand_range(0, 9) == 0) f.path_lsdu[11:0] = 12'($urandom);
      if (rand_range(0, 9) == 0) f.status = rx_status_t'(1 << rand_range(0, 5));
      f.end_delay = (rand_range(0, 19) == 0) ? 0 : rand_range(1, 40);
      send(port, f);
    end

    // the next settings, applied by a driver while a frame runs
    cfg_next              = cfg;
    cfg_next.own_mac      = pool[rand_range(0, 5)];
    cfg_next.mcast_filter = {$urandom, $urandom};
    cfg_next.port_enable  = (rand_range(0, 4) == 0) ? 2'($urandom) : 2'b11;
    if (frame_q[0].size() > 8) wait_done();
  end
  wait_done();
  check(frames_checked == 2 * frames, $sformatf(
        "%0d frames checked of %0d", frames_checked, 2 * frames));
endtask
