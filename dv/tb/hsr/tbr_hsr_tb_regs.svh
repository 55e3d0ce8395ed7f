// =============================================================================
// tbr_hsr_tb_regs.svh : register access by name and node settings
// =============================================================================

// ===========================================================================
// Register map
// ===========================================================================

`include "tbr_hsr_tb_regs_map.svh"

string port_counter_names[16] = '{
    "RECEIVED",
    "FORWARDED",
    "OWN_REMOVED",
    "FWD_DUP",
    "HOST_DUP",
    "NOT_ADMITTED",
    "STOMPED",
    "UNTAGGED",
    "LSDU_ERR",
    "CRC_ERR",
    "RING_DROP",
    "DELIVERED",
    "FWD_DROPPED",
    "OVERSIZE_CUT",
    "SENT_FWD",
    "SENT_LOCAL"
};

string node_counter_names[4] = '{"HOST_TX_DROP_SIZE", "HOST_TX_STORED", "DD.NODE_NEW",
                                 "DD.TABLE_FULL"};

function automatic logic [19:0] reg_address(string name);
  if (!reg_map.exists(name)) $fatal(1, "no register named %s", name);
  return reg_map[name];
endfunction

// ===========================================================================
// Access by name
// ===========================================================================

task automatic axil_write(logic [19:0] address, logic [31:0] value,
                          logic [1:0] want = AXI_RESP_OKAY, logic [3:0] strobe = 4'hF);
  logic [1:0] response;
  axil.write(address, value, response, strobe);
  check(response == want, $sformatf(
        "write of %05x answered %0d, expected %0d", address, response, want));
endtask

task automatic axil_read(logic [19:0] address, output logic [31:0] value,
                         input logic [1:0] want = AXI_RESP_OKAY);
  logic [1:0] response;
  axil.read(address, value, response);
  check(response == want, $sformatf(
        "read of %05x answered %0d, expected %0d", address, response, want));
endtask

task automatic reg_write(string name, logic [31:0] value, logic [1:0] want = AXI_RESP_OKAY);
  axil_write(reg_address(name), value, want);
endtask

task automatic reg_read(string name, output logic [31:0] value,
                        input logic [1:0] want = AXI_RESP_OKAY);
  axil_read(reg_address(name), value, want);
endtask

task automatic reg_expect(string name, logic [31:0] want_value, logic [31:0] mask = '1);
  logic [31:0] value;
  reg_read(name, value);
  check((value & mask) == (want_value & mask), $sformatf(
        "register %s reads %08x, expected %08x (mask %08x)", name, value, want_value, mask));
endtask

// ===========================================================================
// Node settings, mirrored in the model
// ===========================================================================

task automatic set_own_mac(logic [47:0] mac);
  reg_write("MAC_LO", mac[31:0]);
  reg_write("MAC_HI", {16'h0, mac[47:32]});
  model.settings.own_mac = mac;
endtask

task automatic set_filter(logic [63:0] filter);
  reg_write("MCAST_LO", filter[31:0]);
  reg_write("MCAST_HI", filter[63:32]);
  model.settings.mcast_filter = filter;
endtask

// sets the filter bit of each destination given
task automatic take_multicast(logic [47:0] destination);
  logic [63:0] filter;
  filter = model.settings.mcast_filter;
  filter[mcast_index(destination)] = 1'b1;
  set_filter(filter);
endtask

task automatic set_node_ctrl(bit enable_a, bit enable_b, bit forward);
  reg_write("NODE_CTRL", {23'h0, forward, 6'h0, enable_b, enable_a});
  model.settings.port_enable[0] = enable_a;
  model.settings.port_enable[1] = enable_b;
  model.settings.fwd_enable     = forward;
  model.port_up[0]              = enable_a && !ring.link_down_at_node[0];
  model.port_up[1]              = enable_b && !ring.link_down_at_node[1];
endtask

task automatic set_net_id(logic [2:0] net_id);
  reg_write("NET_ID", {29'h0, net_id});
  model.settings.net_id = net_id;
endtask

task automatic set_forget(int forget_ms);
  reg_write("DD.FORGET", forget_ms);
  model.settings.forget_ms = forget_ms;
  model.dd.forget_ms       = forget_ms;
endtask

task automatic set_headroom(int words);
  reg_write("RX_HEADROOM", words);
  model.settings.headroom_words = words;
endtask

task automatic set_phy_delays(int rx_a, int rx_b, int tx_a, int tx_b);
  reg_write("RX_PHY_DELAY_A", rx_a);
  reg_write("RX_PHY_DELAY_B", rx_b);
  reg_write("TX_PHY_DELAY_A", tx_a);
  reg_write("TX_PHY_DELAY_B", tx_b);
  model.settings.rx_phy_delay = '{rx_a, rx_b};
  model.settings.tx_phy_delay = '{tx_a, tx_b};
endtask

// A rate of whole nanoseconds per core cycle makes the millisecond tick come
// faster, so the table times of the forget, quiet and trial rules pass in
// reach of a simulation. The write acts on the edge of its acknowledge,
// which lies within a few cycles of the response.
task automatic set_rate_ns(int rate_ns);
  reg_write("CLK.RATE_FRAC", 0);
  reg_write("CLK.RATE_NS", rate_ns);
  model.clock.rate_change($realtime - 2.0 * CORE_PERIOD_NS, real'(rate_ns));
endtask

// ===========================================================================
// Counters against the model
// ===========================================================================

task automatic check_counters();
  logic [31:0] value;
  longint      want;
  longint      dropped_read[2];
  longint      refused_read[2];
  for (int port = 0; port < 2; port++) begin
    model.count[model.counter_name("STOMPED", port)]    = tx_check[port].stomped;
    model.count[model.counter_name("SENT_FWD", port)]   = tx_check[port].sent_fwd;
    model.count[model.counter_name("SENT_LOCAL", port)] = tx_check[port].sent_local;
  end
  foreach (port_counter_names[index]) begin
    for (int port = 0; port < 2; port++) begin
      string name;
      string base;
      base = port_counter_names[index];
      name = model.counter_name(base, port);
      reg_read(name, value);
      want = model.counted(base, port);
      if (base == "FWD_DROPPED" || base == "NOT_ADMITTED") begin
        // a bad frame a full buffer may have refused counts in either
        check(value >= want && value <= want + model.counted("DROP_OR_REFUSE", port), $sformatf(
              "counter %s reads %0d, model %0d and up to %0d more", name, value, want,
              model.counted("DROP_OR_REFUSE", port)));
        if (base == "FWD_DROPPED") dropped_read[port] = value;
        else refused_read[port] = value;
      end else if (base == "OVERSIZE_CUT") begin
        check(value >= want && value <= want + model.counted("OVERSIZE_MAYBE", port), $sformatf(
              "counter %s reads %0d, model %0d and up to %0d more", name, value, want,
              model.counted("OVERSIZE_MAYBE", port)));
      end else begin
        check(value == want, $sformatf("counter %s reads %0d, model %0d", name, value, want));
      end
    end
  end
  for (int port = 0; port < 2; port++) begin
    want = model.counted("FWD_DROPPED", port) + model.counted("NOT_ADMITTED", port)
        + model.counted("DROP_OR_REFUSE", port);
    check(dropped_read[port] + refused_read[port] == want, $sformatf(
          "port %s: FWD_DROPPED and NOT_ADMITTED read %0d and %0d, model %0d in all",
          port_name(port), dropped_read[port], refused_read[port], want));
  end
  foreach (node_counter_names[index]) begin
    reg_read(node_counter_names[index], value);
    want = model.counted(node_counter_names[index], -1);
    check(value == want, $sformatf(
          "counter %s reads %0d, model %0d", node_counter_names[index], value, want));
  end
endtask

// ===========================================================================
// Egress stamps
// ===========================================================================

// Reads every stamp of a port's FIFO and checks each against the exact SFD
// time the monitor saw, in order, with its tag.
task automatic check_egress_stamps(int port, output real worst_ns);
  string       prefix;
  logic [31:0] tag_word;
  logic [31:0] ns_word;
  logic [31:0] sec_lo;
  logic [31:0] sec_hi;
  worst_ns = 0.0;
  prefix   = port == 0 ? "TS_A_" : "TS_B_";
  while (tx_check[port].stamp_t.size() > 0) begin
    realtime    t_sfd;
    logic [7:0] tag;
    real        want;
    real        error_ns;
    t_sfd = tx_check[port].stamp_t.pop_front();
    tag   = tx_check[port].stamp_tag.pop_front();
    reg_read({prefix, "TAG"}, tag_word);
    if (tag_word[31] !== 1'b1) begin
      // a stamp that entered an empty FIFO is held three cycles later
      reg_read({prefix, "TAG"}, tag_word);
    end
    check(tag_word[31] === 1'b1, $sformatf(
          "port %s: egress stamp of the SFD at %0.1f ns missing (%08x)", port_name(port), t_sfd,
          tag_word));
    if (tag_word[31] !== 1'b1) continue;
    check(tag_word[7:0] == tag && tag_word[30] == 1'b0, $sformatf(
          "port %s: egress stamp tag %02x lost %0d, expected tag %02x", port_name(port),
          tag_word[7:0], tag_word[30], tag));
    reg_read({prefix, "NS"}, ns_word);
    reg_read({prefix, "SEC_LO"}, sec_lo);
    reg_read({prefix, "SEC_HI"}, sec_hi);
    want = model.clock.mono_at(t_sfd) + real'(model.settings.tx_phy_delay[port]);
    error_ns = real'(longint'({sec_hi[15:0], sec_lo}) * 64'd1_000_000_000 + longint'(ns_word[29:0]))
        - want;
    if ((error_ns < 0 ? -error_ns : error_ns) > worst_ns) worst_ns = error_ns < 0 ? -error_ns : error_ns;
    check(error_ns <= STAMP_BOUND_NS && error_ns >= -STAMP_BOUND_NS, $sformatf(
          "port %s: egress stamp tag %02x off by %0.3f ns", port_name(port), tag, error_ns));
  end
  reg_read({prefix, "TAG"}, tag_word);
  check(tag_word[31] == 1'b0, $sformatf(
        "port %s: egress stamp FIFO holds a stamp no frame asked for (%08x)", port_name(port),
        tag_word));
endtask
