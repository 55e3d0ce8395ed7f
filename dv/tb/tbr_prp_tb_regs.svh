// =============================================================================
// tbr_prp_tb_regs.svh : register map and register access by name
// =============================================================================

// ===========================================================================
// Register map
// ===========================================================================

`include "tbr_prp_tb_regs_map.svh"

string rx_counter_names[12] = '{
    "RX_GOOD",
    "RX_CRC_ERR",
    "RX_RX_ER",
    "RX_RUNT",
    "RX_OVERSIZE",
    "RX_OVERFLOW",
    "RX_ABORT",
    "HOST_DROP_ROOM",
    "HOST_DROP_HEADROOM",
    "HOST_PRP",
    "HOST_NON_PRP",
    "DD_DISCARD"
};

string dd_counter_names[5] = '{"DUPLICATE", "OUT_OF_WINDOW", "WRONG_LAN", "TABLE_FULL", "NODE_NEW"};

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
// Classification entries
// ===========================================================================

localparam int CLS_TABLE_CLASS = 0;
localparam int CLS_TABLE_SUB = 1;

task automatic cls_write_entry(int table_index, int index, logic [111:0] key, logic [111:0] mask,
                               bit enable, bit to_host = 1, bit express = 0,
                               logic [2:0] tclass = 0);
  cls_entry entry;
  reg_write("CLS.KEY0", key[31:0]);
  reg_write("CLS.KEY1", key[63:32]);
  reg_write("CLS.KEY2", key[95:64]);
  reg_write("CLS.KEY3", {16'h0, key[111:96]});
  reg_write("CLS.MASK0", mask[31:0]);
  reg_write("CLS.MASK1", mask[63:32]);
  reg_write("CLS.MASK2", mask[95:64]);
  reg_write("CLS.MASK3", {16'h0, mask[111:96]});
  reg_write("CLS.RESULT", {26'h0, tclass, express, to_host, enable});
  reg_write("CLS.COMMAND", {22'h0, 1'b0, table_index[0], 1'b0, index[6:0]});
  entry = (table_index == CLS_TABLE_CLASS) ? model.class_table[index] : model.sub_table[index];
  entry.key = key;
  entry.mask = mask;
  entry.enable = enable;
  entry.to_host = (table_index == CLS_TABLE_CLASS) ? to_host : 1'b0;
  entry.express = (table_index == CLS_TABLE_CLASS) ? express : 1'b0;
  entry.tclass = (table_index == CLS_TABLE_CLASS) ? tclass : 3'd0;
endtask

// ===========================================================================
// Counters against the model
// ===========================================================================

task automatic check_counters();
  logic [31:0] value;
  foreach (rx_counter_names[index]) begin
    for (int port = 0; port < 2; port++) begin
      string name;
      name = model.counter_name(rx_counter_names[index], port);
      reg_read(name, value);
      check(value == model.counted(rx_counter_names[index], port), $sformatf(
            "counter %s reads %0d, model %0d",
            name,
            value,
            model.counted(
                rx_counter_names[index], port
            )
            ));
    end
  end
  reg_read("CLS.HIT_COUNT", value);
  check(value == model.counted("CLS_HIT", -1), $sformatf(
        "HIT_COUNT reads %0d, model %0d", value, model.counted("CLS_HIT", -1)));
  reg_read("CLS.MISS_COUNT", value);
  check(value == model.counted("CLS_MISS", -1), $sformatf(
        "MISS_COUNT reads %0d, model %0d", value, model.counted("CLS_MISS", -1)));
  reg_read("CLS.SUB_COUNT", value);
  check(value == model.counted("CLS_SUB", -1), $sformatf(
        "SUB_COUNT reads %0d, model %0d", value, model.counted("CLS_SUB", -1)));
  reg_expect("CLS.DROP_COUNT", 0);
  foreach (dd_counter_names[index]) begin
    reg_read({"DD.", dd_counter_names[index]}, value);
    check(value == model.counted(dd_counter_names[index], -1), $sformatf(
          "%s reads %0d, model %0d",
          dd_counter_names[index],
          value,
          model.counted(
              dd_counter_names[index], -1
          )
          ));
  end
  reg_expect("DD.STASH_USED", model.stash_used());
endtask

task automatic set_forget(int milliseconds);
  reg_write("DD.FORGET", milliseconds);
  model.forget_ms = milliseconds;
endtask

task automatic set_headroom(int words);
  reg_write("RX_HEADROOM", words);
  model.headroom_words = words;
endtask

task automatic set_phy_delay(int port, int delay_ns);
  reg_write(port == 0 ? "PHY_DELAY_A" : "PHY_DELAY_B", delay_ns);
  model.phy_delay_ns[port] = delay_ns;
endtask

// ===========================================================================
// Time base
// ===========================================================================

// PTP and monotonic time of one snapshot share the cycle and the fraction, so
// their difference is the exact offset of PTP time
task automatic sync_ptp_offset();
  logic   [31:0] fraction;
  logic   [31:0] nanoseconds;
  logic   [31:0] seconds_low;
  logic   [31:0] seconds_high;
  logic   [31:0] mono_low;
  logic   [31:0] mono_high;
  longint        ptp;
  longint        mono;
  reg_read("CLK.PTP_FRAC", fraction);
  reg_read("CLK.PTP_NS", nanoseconds);
  reg_read("CLK.PTP_SEC_LO", seconds_low);
  reg_read("CLK.PTP_SEC_HI", seconds_high);
  reg_read("CLK.MONO_NS_LO", mono_low);
  reg_read("CLK.MONO_NS_HI", mono_high);
  check(seconds_high == 0, "PTP seconds above 2^32 are outside what the testbench compares");
  ptp = longint'(seconds_low) * 64'd1_000_000_000 + longint'(nanoseconds[29:0]);
  mono = longint'({mono_high[15:0], mono_low});
  model.clock.ptp_offset_ns = ptp - mono;
endtask

task automatic set_ptp_time(logic [31:0] seconds, logic [29:0] nanoseconds);
  reg_write("CLK.SET_SEC_LO", seconds);
  reg_write("CLK.SET_SEC_HI", 0);
  reg_write("CLK.SET_NS", nanoseconds);
  sync_ptp_offset();
endtask

// ===========================================================================
// Publications and LANs
// ===========================================================================

task automatic lans_up(logic [1:0] lans = 2'b11);
  logic    [31:0] status;
  realtime        limit;
  reg_write("TX.LAN_CTRL", {22'h0, lans, 6'h0, lans});
  limit = $realtime + 5000.0;
  do begin
    reg_read("TX.LAN_STATUS", status);
    if ($realtime > limit) $fatal(1, "LANs not up: LAN_STATUS %08x", status);
  end while (status[1:0] != lans);
endtask

// template of case 'name' into slot 'pub', then the configuration
task automatic pub_setup(int pub, string name, logic [1:0] lans, longint unsigned t_min,
                         longint unsigned t_max, int tal_mult, int trip_input, bit bound = 1);
  bytes_t          template_bytes;
  logic     [31:0] status;
  pub_model        state;
  template_bytes = cases_tx.get(name);
  for (int word = 0; word < 128; word++) begin
    logic [31:0] value;
    value = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (4 * word + lane < template_bytes.size()) value[8*lane+:8] = template_bytes[4*word+lane];
    end
    axil_write(reg_address("TX.TPL_STAGE") + 4 * word, value);
  end
  reg_write("TX.TPL_COMMIT", pub);
  do reg_read("TX.TPL_STATUS", status); while (status[0]);

  state                = tx_check.pubs[pub];
  state.template_bytes = template_bytes;
  state.length         = template_bytes.size();
  state.off_stnum      = cases_tx.get_meta(name, "off_stnum");
  state.off_sqnum      = cases_tx.get_meta(name, "off_sqnum");
  state.off_tal        = cases_tx.get_meta(name, "off_tal");
  state.off_t          = cases_tx.get_meta(name, "off_t");
  state.lans           = lans;
  state.t_min          = t_min;
  state.t_max          = t_max;
  state.tal_mult       = tal_mult;
  state.trip_input     = trip_input;
  state.bound          = bound;

  reg_write("PUB.STG_LANS", lans);
  reg_write("PUB.STG_T_MIN_LO", t_min[31:0]);
  reg_write("PUB.STG_T_MIN_HI", t_min[35:32]);
  reg_write("PUB.STG_T_MAX_LO", t_max[31:0]);
  reg_write("PUB.STG_T_MAX_HI", t_max[35:32]);
  reg_write("PUB.STG_TAL_MULT", tal_mult);
  reg_write("PUB.STG_OFF_A", {7'h0, 9'(state.off_sqnum), 7'h0, 9'(state.off_stnum)});
  reg_write("PUB.STG_OFF_B", {7'h0, 9'(state.off_t), 7'h0, 9'(state.off_tal)});
  reg_write("PUB.STG_LENGTH", state.length);
  reg_write("PUB.STG_TRIP", {23'h0, bound, 5'h0, 3'(trip_input)});
  reg_write("PUB.COMMIT", pub);
  reg_write("PUB.ENABLE", pub);
  state.enabled = 1;
endtask

// ===========================================================================
// Subscriptions
// ===========================================================================

// classification entry and supervision configuration of one subscription
task automatic sub_setup(int sub, logic [111:0] key, logic [111:0] mask, int members,
                         logic [15:0] position[32], bit enable = 1, logic [7:0] pdu_tag = 8'h61,
                         logic [7:0] dataset_tag = 8'hAB);
  cls_write_entry(CLS_TABLE_SUB, sub, key, mask, 1);
  reg_write("SUB.STG_CONFIG", {18'h0, 6'(members), 7'h0, enable});
  reg_write("SUB.STG_TAGS", {16'h0, dataset_tag, pdu_tag});
  for (int pair = 0; pair < 16; pair++) begin
    axil_write(reg_address("SUB.STG_MEMBER0") + 4 * pair, {position[2*pair+1], position[2*pair]});
  end
  begin
    realtime from;
    from = $realtime;
    reg_write("SUB.SUB_COMMAND", {22'h0, 2'd0, 1'b0, 7'(sub)});
    model.supervision.configure(sub, enable, members, position, pdu_tag, dataset_tag, from,
                                $realtime);
  end
endtask

// A frame event carries the frame's ingress stamp, within 4 ns. An expiry or
// configuration event carries the PTP time of its cycle, which lies in the
// window the model gives.
task automatic check_event_stamp(sub_event item, logic [31:0] nanoseconds, logic [31:0] seconds);
  longint absolute;
  real    stamp;
  real    other;
  absolute = longint'(seconds) * 64'd1_000_000_000 + longint'(nanoseconds[29:0]);
  check(nanoseconds[31:30] == 0 && nanoseconds[29:0] < 30'd1_000_000_000, $sformatf(
        "event stamp nanoseconds %08x out of range", nanoseconds));
  stamp = real'(absolute - item.offset_ns);
  other = real'(absolute - item.offset_alt_ns);
  if (item.cause == 0) begin
    stamp = stamp - item.stamp_ns;
    other = other - item.stamp_ns;
    if ((other < 0 ? -other : other) < (stamp < 0 ? -stamp : stamp)) stamp = other;
    check(stamp <= 4.0 && stamp >= -4.0, $sformatf(
          "frame event of subscription %0d: stamp off by %0.3f ns", item.sub, stamp));
  end else begin
    check(
        (stamp >= item.stamp_lo_ns - 2.0 && stamp <= item.stamp_hi_ns + 2.0)
          || (other >= item.stamp_lo_ns - 2.0 && other <= item.stamp_hi_ns + 2.0),
        $sformatf(
        "%s event of subscription %0d: stamp %0.1f ns outside %0.1f to %0.1f ns",
        item.cause == 1 ? "expiry" : "configuration",
        item.sub,
        stamp,
        item.stamp_lo_ns,
        item.stamp_hi_ns
        ));
  end
endtask

// the event queue against the model, entry by entry
task automatic check_sub_events();
  logic [31:0] word   [4];
  logic [31:0] status;
  reg_read("SUB.EVQ_STATUS", status);
  check(status[5:0] == model.supervision.events.size() && status[8] == model.supervision.overflow,
        $sformatf("EVQ_STATUS %08x, model holds %0d entries, overflow %0d", status,
                  model.supervision.events.size(), model.supervision.overflow));
  while (model.supervision.events.size() > 0) begin
    sub_event item;
    real      stamp;
    item = model.supervision.events.pop_front();
    reg_read("SUB.EVQ_ENTRY0", word[0]);
    reg_read("SUB.EVQ_ENTRY1", word[1]);
    reg_read("SUB.EVQ_ENTRY2", word[2]);
    reg_read("SUB.EVQ_ENTRY3", word[3]);
    check(
        word[0][31] && word[0][6:0] == item.sub && word[0][17:16] == item.cause
          && word[0][26:24] == item.quality && word[1] == item.dataset,
        $sformatf(
        "event %08x %08x, expected subscription %0d cause %0d quality %0d data %08x",
        word[0],
        word[1],
        item.sub,
        item.cause,
        item.quality,
        item.dataset
        ));
    check_event_stamp(item, word[2], word[3]);
  end
  reg_read("SUB.EVQ_ENTRY0", word[0]);
  check(word[0] == 0, $sformatf("EVQ_ENTRY0 %08x from an empty queue", word[0]));
endtask

task automatic check_sub_counters();
  reg_expect("SUB.CNT_MALFORMED", model.supervision.counted("CNT_MALFORMED"));
  reg_expect("SUB.CNT_CUTOFF", model.supervision.counted("CNT_CUTOFF"));
  reg_expect("SUB.CNT_OUT_OF_SEQ", model.supervision.counted("CNT_OUT_OF_SEQ"));
  reg_expect("SUB.CNT_EXPIRED", model.supervision.counted("CNT_EXPIRED"));
  reg_expect("SUB.CNT_OVERRUN", 0);
endtask

// ===========================================================================
// Register map test
// ===========================================================================

function automatic int unsigned reg_window(string name);
  return reg_map[name] >> 16;
endfunction

// address of instance 'index' of a register, indexed or not
function automatic logic [19:0] reg_instance(string name, int index);
  return 20'(reg_map[name] + (reg_stride.exists(name) ? index * reg_stride[name] : 0));
endfunction

function automatic int reg_last(string name);
  return reg_count.exists(name) ? reg_count[name] - 1 : 0;
endfunction

function automatic bit reg_mapped(logic [19:0] address);
  foreach (reg_access[name]) begin
    for (int index = 0; index <= reg_last(name); index++) begin
      if (reg_instance(name, index) == address) return 1;
    end
  end
  return 0;
endfunction

// every register with a stated reset value reads it, first and last instance
task automatic check_reset_values(string when);
  logic [31:0] value;
  int          step;
  foreach (reg_reset[name]) begin
    if (reg_access[name] == "WO") continue;
    step = reg_last(name) > 0 ? reg_last(name) : 1;
    for (int index = 0; index <= reg_last(name); index += step) begin
      axil_read(reg_instance(name, index), value);
      check(value == reg_reset[name], $sformatf(
            "%s: %s[%0d] reads %08x, reset value %08x", when, name, index, value, reg_reset[name]));
    end
  end
endtask

task automatic test_regs_map();
  logic [31:0] value;
  logic [31:0] first;
  logic [19:0] address;
  logic [19:0] probes      [ $];
  int          unmapped;
  int          high_offsets[];

  high_offsets = '{'h0FFC, 'h1200, 'h1800, 'h1030, 'h1068, 'h2FB0, 'h3000, 'h8000, 'hFFFC};

  check_counters_at_end = 1;
  check_reset_values("after power-on reset");

  // read-only registers refuse writes and keep their value
  foreach (reg_access[name]) begin
    if (reg_access[name] != "RO") continue;
    axil_write(reg_instance(name, 0), 32'hFFFF_FFFF, AXI_RESP_SLVERR);
  end
  check_reset_values("after writes of read-only registers");

  // write-only registers read zero
  foreach (reg_access[name]) begin
    if (reg_access[name] != "WO") continue;
    axil_read(reg_instance(name, 0), value, AXI_RESP_OKAY);
    check(value == 0, $sformatf("write-only %s reads %08x", name, value));
  end

  // unimplemented addresses of every window: the low registers, the ends of
  // the indexed blocks and the top of the window
  for (int window = 0; window < 7; window++) begin
    for (int offset = 0; offset < 'h300; offset += 4) begin
      probes.push_back(20'(window * 'h10000 + offset));
    end
    foreach (high_offsets[slot]) probes.push_back(20'(window * 'h10000 + high_offsets[slot]));
  end
  unmapped = 0;
  foreach (probes[slot]) begin
    address = probes[slot];
    if (reg_mapped(address)) continue;
    unmapped++;
    axil_read(address, value, AXI_RESP_SLVERR);
    check(value == 0, $sformatf("unimplemented %05x reads %08x", address, value));
    axil_write(address, 32'hFFFF_FFFF, AXI_RESP_SLVERR);
  end
  check(unmapped > 600, $sformatf("only %0d unimplemented addresses probed", unmapped));
  check_reset_values("after writes of unimplemented addresses");

  // reserved windows
  for (int window = 7; window < 16; window++) begin
    axil_read(20'(window * 'h10000 + 'h10), value, AXI_RESP_DECERR);
    check(value == 0, $sformatf("reserved window %0d reads %08x", window, value));
    axil_write(20'(window * 'h10000 + 'h10), 32'hFFFF_FFFF, AXI_RESP_DECERR);
  end

  // the snapshot words of the time base hold one capture until the next
  reg_read("CLK.PTP_FRAC", first);
  reg_read("CLK.PTP_NS", first);
  wait_ns(500.0);
  reg_read("CLK.PTP_NS", value);
  check(value == first, $sformatf("PTP_NS moved from %08x to %08x uncaptured", first, value));
  reg_read("CLK.MONO_FRAC", value);
  reg_read("CLK.PTP_NS", value);
  check(value != first, "PTP_NS unchanged by a new capture 500 ns later");

  // every register that can be written takes a value, and a core reset
  // returns all of them
  foreach (reg_reset[name]) begin
    if (reg_access[name] != "RW") continue;
    axil_write(reg_instance(name, 0), reg_reset[name] ^ 32'h1);
  end
  core_reset(4, 0);
  check_reset_values("after a core reset");
endtask
