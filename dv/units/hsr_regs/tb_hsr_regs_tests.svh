// =============================================================================
// tb_hsr_regs_tests.svh : tests of the tbr_hsr_regs testbench
// =============================================================================

// ===========================================================================
// Expected values, as doc/hsr/regs.rst gives them
// ===========================================================================

// writable bits of each read-write register of window 0
function automatic logic [31:0] rw_mask(string name);
  case (name)
    "SCRATCH", "MAC_LO", "MCAST_LO", "MCAST_HI":                            return 32'hFFFF_FFFF;
    "IRQ_ENABLE":                                                           return 32'h0000_003F;
    "RX_HEADROOM":                                                          return 32'h0000_1FFF;
    "NODE_CTRL":                                                            return 32'h0000_0103;
    "NET_ID":                                                               return 32'h0000_0007;
    "MAC_HI":                                                               return 32'h0000_FFFF;
    "RX_PHY_DELAY_A", "RX_PHY_DELAY_B", "TX_PHY_DELAY_A", "TX_PHY_DELAY_B": return 32'h0000_FFFF;
    default: begin
      fail($sformatf("no mask for %s", name));
      return '0;
    end
  endcase
endfunction

function automatic bit is_window0(string name);
  for (int i = 0; i < name.len(); i++) if (name[i] == ".") return 1'b0;
  return 1'b1;
endfunction

function automatic tstamp_t random_ts();
  tstamp_t ts;
  ts.sec = {16'($urandom), $urandom};
  ts.ns  = NS_W'($urandom % 1_000_000_000);
  return ts;
endfunction

// ===========================================================================
// Reset values
// ===========================================================================

task automatic test_reset();
  logic [31:0] data;
  int          seen;
  seen = 0;
  foreach (reg_map[name]) begin
    if (!is_window0(name)) continue;
    rd_value(addr_of(name), data);
    if (reg_reset.exists(name)) begin
      check(data == reg_reset[name], $sformatf(
            "%s after reset: %08h expected %08h", name, data, reg_reset[name]));
    end else begin
      check((name == "PORT_STATUS") && (data == 32'h0), $sformatf(
            "%s after reset: %08h, no reset value", name, data));
    end
    seen++;
  end
  check(seen == 64, $sformatf("%0d registers in window 0, expected 64", seen));

  // settings outputs after reset
  check(cfg.port_enable == 2'b11, "both ports enabled after reset");
  check(cfg.fwd_enable == 1'b1, "forwarding enabled after reset");
  check(cfg.own_mac == 48'h0, "own MAC zero after reset");
  check(cfg.net_id == 3'h0, "NetId zero after reset");
  check(cfg.mcast_filter == 64'h0, "multicast filter empty after reset");
  check(headroom == 13'd3200, $sformatf("headroom %0d after reset", headroom));
  check(rx_delay == '0 && tx_delay == '0, "PHY delays zero after reset");
  check(irq == 1'b0, "interrupt low after reset");
  check(stamp_pop == '0, "no stamp pop after reset");
endtask

// ===========================================================================
// Settings and status
// ===========================================================================

task automatic test_settings();
  string        rw_names     [$];
  logic  [31:0] written      [string];
  logic  [31:0] data;
  logic  [31:0] mac_lo;
  logic  [31:0] mac_hi;
  logic  [47:0] mac_before;
  logic  [63:0] mcast_before;

  foreach (reg_access[name]) begin
    if (is_window0(name) && (reg_access[name] == "RW")) rw_names.push_back(name);
  end
  check(rw_names.size() == 13, $sformatf("%0d RW registers, expected 13", rw_names.size()));

  // every read-write register keeps its fields
  for (int round = 0; round < 4; round++) begin
    rw_names.shuffle();
    foreach (rw_names[i]) begin
      written[rw_names[i]] = $urandom;
      wr_check(addr_of(rw_names[i]), written[rw_names[i]], AXI_RESP_OKAY, rw_names[i]);
    end
    rw_names.shuffle();
    foreach (rw_names[i]) begin
      rd_check(addr_of(rw_names[i]), written[rw_names[i]] & rw_mask(rw_names[i]), AXI_RESP_OKAY,
               rw_names[i]);
    end

    // the outputs follow the values in force
    check(cfg.port_enable == written["NODE_CTRL"][1:0], "port enables follow NODE_CTRL");
    check(cfg.fwd_enable == written["NODE_CTRL"][8], "forwarding enable follows NODE_CTRL");
    check(cfg.net_id == written["NET_ID"][2:0], "NetId follows NET_ID");
    check(headroom == written["RX_HEADROOM"][12:0], "headroom follows RX_HEADROOM");
    check(
        rx_delay[0] == written["RX_PHY_DELAY_A"][15:0] &&
          rx_delay[1] == written["RX_PHY_DELAY_B"][15:0],
        "receive delays");
    check(
        tx_delay[0] == written["TX_PHY_DELAY_A"][15:0] &&
          tx_delay[1] == written["TX_PHY_DELAY_B"][15:0],
        "transmit delays");
  end

  // the low words are staged until the high word is written
  mac_before   = cfg.own_mac;
  mcast_before = cfg.mcast_filter;
  mac_lo       = 32'h0A1B_2C3D;
  mac_hi       = 32'hFFFF_0200;
  wr_check(addr_of("MAC_LO"), mac_lo, AXI_RESP_OKAY, "MAC_LO");
  repeat (3) @(posedge clk);
  check(cfg.own_mac == mac_before, "MAC changed by the low word alone");
  wr_check(addr_of("MAC_HI"), mac_hi, AXI_RESP_OKAY, "MAC_HI");
  check(cfg.own_mac == 48'h0200_0A1B_2C3D, $sformatf("MAC in force %012h", cfg.own_mac));
  wr_check(addr_of("MCAST_LO"), 32'h8000_0001, AXI_RESP_OKAY, "MCAST_LO");
  repeat (3) @(posedge clk);
  check(cfg.mcast_filter == mcast_before, "filter changed by the low word alone");
  wr_check(addr_of("MCAST_HI"), 32'h4000_0002, AXI_RESP_OKAY, "MCAST_HI");
  check(cfg.mcast_filter == 64'h4000_0002_8000_0001, $sformatf(
        "filter in force %016h", cfg.mcast_filter));
  rd_check(addr_of("MAC_LO"), mac_lo, AXI_RESP_OKAY, "staged MAC_LO kept after commit");

  // status registers return their inputs
  for (int round = 0; round < 4; round++) begin
    up          = 2'($urandom);
    fwd_fill[0] = 12'($urandom);
    fwd_fill[1] = 12'($urandom);
    host_status = hsr_host_status_t'({$urandom, $urandom, $urandom});
    rd_check(addr_of("PORT_STATUS"), 32'(up), AXI_RESP_OKAY, "PORT_STATUS");
    rd_check(addr_of("FWD_FILL"), {4'b0, fwd_fill[1], 4'b0, fwd_fill[0]}, AXI_RESP_OKAY,
             "FWD_FILL");
    rd_check(addr_of("RING_STATUS_A"), {
             7'b0, host_status.ring_frames[0], 3'b0, host_status.ring_fill[0]}, AXI_RESP_OKAY,
             "RING_STATUS_A");
    rd_check(addr_of("RING_STATUS_B"), {
             7'b0, host_status.ring_frames[1], 3'b0, host_status.ring_fill[1]}, AXI_RESP_OKAY,
             "RING_STATUS_B");
    rd_check(addr_of("HOST_TX_FILL"), {3'b0, host_status.nrm_fill, 5'b0, host_status.exp_fill},
             AXI_RESP_OKAY, "HOST_TX_FILL");
    rd_check(addr_of("HOST_TX_UNSENT"), {25'b0, host_status.unsent}, AXI_RESP_OKAY,
             "HOST_TX_UNSENT");
  end

  // a reset returns the settings
  do_reset();
  check(
      cfg.port_enable == 2'b11 && cfg.fwd_enable && cfg.own_mac == '0 &&
        cfg.mcast_filter == '0 && headroom == 13'd3200,
      "settings after a second reset");
  rd_check(addr_of("MAC_LO"), 32'h0, AXI_RESP_OKAY, "staged MAC_LO after reset");
endtask

// ===========================================================================
// Response rules and windows 1 and 2
// ===========================================================================

task automatic test_access();
  logic [19:0] holes[6] = '{20'h0_000C, 20'h0_00FC, 20'h0_0140, 20'h0_01C0, 20'h0_0208, 20'h0_FFFC};
  logic [1:0] resp;
  int logged;

  // unimplemented offsets of window 0
  foreach (holes[i]) begin
    rd_check(holes[i], 32'h0, AXI_RESP_SLVERR, "unimplemented");
    wr_check(holes[i], 32'hFFFF_FFFF, AXI_RESP_SLVERR, "unimplemented");
  end

  // every read-only register refuses a write and keeps its value
  up = 2'b10;
  foreach (reg_access[name]) begin
    logic [31:0] old_value;
    if (!is_window0(name) || (reg_access[name] != "RO")) continue;
    if ((name == "TS_A_TAG") || (name == "TS_B_TAG")) continue;
    rd_value(addr_of(name), old_value);
    wr_check(addr_of(name), ~old_value, AXI_RESP_SLVERR, name);
    rd_check(addr_of(name), old_value, AXI_RESP_OKAY, {name, " after a refused write"});
  end

  // a partial write strobe is refused
  wr_check(addr_of("SCRATCH"), 32'h1234_5678, AXI_RESP_OKAY, "SCRATCH");
  axi_write(addr_of("SCRATCH"), 32'hDEAD_BEEF, 4'h7, resp);
  check(resp == AXI_RESP_SLVERR, $sformatf("partial strobe: resp %0d", resp));
  rd_check(addr_of("SCRATCH"), 32'h1234_5678, AXI_RESP_OKAY, "SCRATCH after partial strobe");
  axi_write(addr_of("NODE_CTRL"), 32'h0, 4'h0, resp);
  check(resp == AXI_RESP_SLVERR, "empty strobe refused");
  check(cfg.port_enable == 2'b11 && cfg.fwd_enable, "enables kept after a refused write");

  // windows 1 and 2 reach their units, address bits [1:0] dropped
  for (int unit = 1; unit < WIN_N; unit++) begin
    logic [15:0] offset;
    logic [31:0] value;
    for (int k = 0; k < 6; k++) begin
      offset = 16'($urandom) & 16'hFFF0;
      value  = $urandom;
      logged = cfg_log[unit].size();
      wr_check({4'(unit), offset | 16'h3}, value, AXI_RESP_OKAY, "cfg write");
      check(cfg_log[unit].size() == logged + 1, "cfg write reached its unit once");
      if (cfg_log[unit].size() == logged + 1) begin
        check(
            cfg_log[unit][logged].write && (cfg_log[unit][logged].addr == offset) &&
              (cfg_log[unit][logged].wdata == value),
            $sformatf(
            "window %0d write: %0b %04h %08h",
            unit,
            cfg_log[unit][logged].write,
            cfg_log[unit][logged].addr,
            cfg_log[unit][logged].wdata
            ));
      end
      rd_check({4'(unit), offset | 16'h1}, unit_rdata(unit, offset), AXI_RESP_OKAY, "cfg read");
      check(
          cfg_log[unit].size() == logged + 2 && !cfg_log[unit][logged+1].write &&
            (cfg_log[unit][logged+1].addr == offset),
          "cfg read reached its unit once");
    end

    // a refusal of the unit is SLVERR with read data zero
    rd_check({4'(unit), 16'hFFFC}, 32'h0, AXI_RESP_SLVERR, "refused by the unit");
    wr_check({4'(unit), 16'hFFFC}, 32'h1, AXI_RESP_SLVERR, "refused by the unit");

    // a partial strobe never reaches the unit
    logged = cfg_log[unit].size();
    axi_write({4'(unit), 16'h0010}, 32'h5, 4'h3, resp);
    check(resp == AXI_RESP_SLVERR, "partial strobe to a unit window");
    check(cfg_log[unit].size() == logged, "partial strobe reached the unit");
  end

  // windows 3 to 15 are not implemented and reach no unit
  logged = cfg_log[1].size() + cfg_log[2].size();
  for (int window = 3; window < 16; window++) begin
    rd_check({4'(window), 16'h0000}, 32'h0, AXI_RESP_DECERR, "unimplemented window");
    wr_check({4'(window), 16'h0004}, 32'hFFFF_FFFF, AXI_RESP_DECERR, "unimplemented window");
  end
  check(cfg_log[1].size() + cfg_log[2].size() == logged, "an unimplemented window reached a unit");
endtask

// ===========================================================================
// Counters
// ===========================================================================

task automatic test_count();
  longint expected[COUNT_N];
  logic [31:0] data;

  for (int i = 0; i < COUNT_N; i++) expected[i] = 0;

  // random events on every counter at once
  for (int burst = 0; burst < 3; burst++) begin
    for (int cyc = 0; cyc < 300; cyc++) begin
      logic [COUNT_N-1:0] pick;
      for (int i = 0; i < COUNT_N; i++) pick[i] = ($urandom % 4) == 0;
      ev_now <= pick;
      @(posedge clk);
      for (int i = 0; i < COUNT_N; i++) expected[i] += pick[i];
    end
    ev_now <= '0;
    @(posedge clk);
    for (int i = 0; i < COUNT_N; i++) begin
      rd_check(addr_of(count_name[i]), 32'(expected[i]), AXI_RESP_OKAY, count_name[i]);
    end
  end

  // a write of any value clears
  for (int i = 0; i < COUNT_N; i++) begin
    wr_check(addr_of(count_name[i]), $urandom, AXI_RESP_OKAY, count_name[i]);
    rd_check(addr_of(count_name[i]), 32'h0, AXI_RESP_OKAY, {count_name[i], " after clear"});
  end

  // an event in the cycle of the clearing write is counted after the clear
  for (int i = 0; i < COUNT_N; i++) begin
    for (int k = 0; k < 3; k++) begin
      ev_now[i] <= 1'b1;
      @(posedge clk);
      ev_now[i] <= 1'b0;
      @(posedge clk);
    end
    rd_check(addr_of(count_name[i]), 32'd3, AXI_RESP_OKAY, count_name[i]);
    clear_addr     = addr_of(count_name[i]) & 20'hFFFF;
    ev_on_clear[i] = 1'b1;
    wr_check(addr_of(count_name[i]), 32'h0, AXI_RESP_OKAY, count_name[i]);
    ev_on_clear[i] = 1'b0;
    rd_check(addr_of(count_name[i]), 32'd1, AXI_RESP_OKAY, {count_name[i], " event met clear"});
  end

  // the neighbours of a cleared counter keep counting
  for (int i = 0; i < COUNT_N; i++) begin
    rd_check(addr_of(count_name[i]), 32'd1, AXI_RESP_OKAY, {count_name[i], " kept"});
  end
endtask

// ===========================================================================
// Egress stamps
// ===========================================================================

task automatic push_stamp(int port, stamp_t value, bit lost);
  @(posedge clk);
  push_q[port].push_back('{value, lost});
endtask

task automatic read_stamp(int port, stamp_t value, bit lost, bit valid);
  string letter;
  letter = (port == 0) ? "A" : "B";
  if (valid) begin
    rd_check(addr_of({"TS_", letter, "_TAG"}), {1'b1, lost, 22'b0, value.tag}, AXI_RESP_OKAY,
             "stamp tag");
    rd_check(addr_of({"TS_", letter, "_NS"}), 32'(value.ts.ns), AXI_RESP_OKAY, "stamp ns");
    rd_check(addr_of({"TS_", letter, "_SEC_LO"}), value.ts.sec[31:0], AXI_RESP_OKAY,
             "stamp sec lo");
    rd_check(addr_of({"TS_", letter, "_SEC_HI"}), 32'(value.ts.sec[47:32]), AXI_RESP_OKAY,
             "stamp sec hi");
  end else begin
    rd_check(addr_of({"TS_", letter, "_TAG"}), 32'h0, AXI_RESP_OKAY, "empty stamp tag");
    rd_check(addr_of({"TS_", letter, "_NS"}), 32'h0, AXI_RESP_OKAY, "empty stamp ns");
    rd_check(addr_of({"TS_", letter, "_SEC_LO"}), 32'h0, AXI_RESP_OKAY, "empty stamp sec lo");
    rd_check(addr_of({"TS_", letter, "_SEC_HI"}), 32'h0, AXI_RESP_OKAY, "empty stamp sec hi");
  end
endtask

task automatic test_stamp();
  stamp_t        sent  [PORT_N][$];
  bit            lost  [PORT_N][$];
  stamp_t        value;
  logic   [31:0] data;

  read_stamp(0, '0, 1'b0, 1'b0);
  read_stamp(1, '0, 1'b0, 1'b0);

  for (int round = 0; round < 3; round++) begin
    for (int port = 0; port < PORT_N; port++) begin
      for (int k = 0; k < 2 + port + round; k++) begin
        value.tag = 8'($urandom);
        value.ts  = random_ts();
        sent[port].push_back(value);
        lost[port].push_back(($urandom % 3) == 0);
        push_stamp(port, value, lost[port][$]);
      end
    end
    repeat (5) @(posedge clk);

    // the snapshot words stay with the stamp taken, whatever is read between
    while (sent[0].size() != 0 || sent[1].size() != 0) begin
      int port;
      port = (sent[0].size() == 0) ? 1 : (sent[1].size() == 0) ? 0 : int'($urandom % 2);
      read_stamp(port, sent[port].pop_front(), lost[port].pop_front(), 1'b1);
    end
    read_stamp(0, '0, 1'b0, 1'b0);
    read_stamp(1, '0, 1'b0, 1'b0);
  end

  // back-to-back tag reads return the entries in order
  for (int k = 0; k < 5; k++) begin
    value.tag = 8'(k + 1);
    value.ts  = random_ts();
    sent[0].push_back(value);
    push_stamp(0, value, 1'b0);
  end
  repeat (5) @(posedge clk);
  for (int k = 0; k < 5; k++) begin
    rd_check(addr_of("TS_A_TAG"), {1'b1, 1'b0, 22'b0, 8'(k + 1)}, AXI_RESP_OKAY,
             "back-to-back tag");
  end
  rd_check(addr_of("TS_A_NS"), 32'(sent[0][4].ts.ns), AXI_RESP_OKAY, "last of the series");
  rd_check(addr_of("TS_A_TAG"), 32'h0, AXI_RESP_OKAY, "series ended");
  check(pops[0] == 2 + 3 + 4 + 5 && pops[1] == 3 + 4 + 5, $sformatf(
        "pops %0d and %0d", pops[0], pops[1]));
  check(fifo_q[0].size() == 0 && fifo_q[1].size() == 0, "FIFOs drained");
endtask

// ===========================================================================
// Interrupt
// ===========================================================================

task automatic irq_expect(logic [5:0] status, bit line, string what);
  repeat (3) @(posedge clk);
  rd_check(addr_of("IRQ_STATUS"), 32'(status), AXI_RESP_OKAY, what);
  check(irq == line, $sformatf("%s: irq %0b expected %0b", what, irq, line));
endtask

task automatic test_irq();
  stamp_t value;
  value.tag = 8'h42;
  value.ts  = random_ts();

  irq_expect(6'h00, 1'b0, "idle");

  // sticky events stay until a write of one, with or without the enable
  ev_now[10] <= 1'b1;  // RING_DROP_A
  @(posedge clk);
  ev_now[10] <= 1'b0;
  irq_expect(6'h08, 1'b0, "ring drop, not enabled");
  wr_check(addr_of("IRQ_ENABLE"), 32'h3F, AXI_RESP_OKAY, "enable all");
  irq_expect(6'h08, 1'b1, "ring drop, enabled");
  wr_check(addr_of("IRQ_STATUS"), 32'h37, AXI_RESP_OKAY, "clear other bits");
  irq_expect(6'h08, 1'b1, "ring drop kept");
  wr_check(addr_of("IRQ_STATUS"), 32'h08, AXI_RESP_OKAY, "clear ring drop");
  irq_expect(6'h00, 1'b0, "ring drop cleared");

  ev_now[16+5] <= 1'b1;  // NOT_ADMITTED_B
  @(posedge clk);
  ev_now[16+5] <= 1'b0;
  irq_expect(6'h10, 1'b1, "not admitted");
  ev_now[32] <= 1'b1;  // HOST_TX_DROP_SIZE
  @(posedge clk);
  ev_now[32] <= 1'b0;
  irq_expect(6'h30, 1'b1, "host drop");
  wr_check(addr_of("IRQ_STATUS"), 32'h30, AXI_RESP_OKAY, "clear both");
  irq_expect(6'h00, 1'b0, "both cleared");

  // an event in the cycle of the clearing write leaves the bit set
  ev_now[16+10] <= 1'b1;  // RING_DROP_B
  @(posedge clk);
  ev_now[16+10] <= 1'b0;
  clear_addr      = addr_of("IRQ_STATUS") & 20'hFFFF;
  ev_on_clear[26] = 1'b1;
  wr_check(addr_of("IRQ_STATUS"), 32'h08, AXI_RESP_OKAY, "clear meeting an event");
  ev_on_clear[26] = 1'b0;
  irq_expect(6'h08, 1'b1, "event met the clear");
  wr_check(addr_of("IRQ_STATUS"), 32'h08, AXI_RESP_OKAY, "clear again");
  irq_expect(6'h00, 1'b0, "cleared");

  // level bits follow their source and ignore writes
  host_status.ring_frames[1] = 9'd3;
  irq_expect(6'h04, 1'b1, "frames in a ring");
  wr_check(addr_of("IRQ_STATUS"), 32'h3F, AXI_RESP_OKAY, "write ones");
  irq_expect(6'h04, 1'b1, "level kept");
  host_status.ring_frames[1] = 9'd0;
  irq_expect(6'h00, 1'b0, "rings empty");

  push_stamp(1, value, 1'b0);
  irq_expect(6'h02, 1'b1, "stamp of port B");
  wr_check(addr_of("IRQ_ENABLE"), 32'h01, AXI_RESP_OKAY, "enable TS_A only");
  irq_expect(6'h02, 1'b0, "stamp of port B masked");
  rd_check(addr_of("TS_B_TAG"), {1'b1, 1'b0, 22'b0, 8'h42}, AXI_RESP_OKAY, "stamp taken");
  irq_expect(6'h00, 1'b0, "no stamp left");
  push_stamp(0, value, 1'b1);
  irq_expect(6'h01, 1'b1, "stamp of port A");
  rd_check(addr_of("TS_A_TAG"), {1'b1, 1'b1, 22'b0, 8'h42}, AXI_RESP_OKAY, "stamp taken, lost");
  irq_expect(6'h00, 1'b0, "no stamp left");
endtask
