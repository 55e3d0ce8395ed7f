// =============================================================================
// tbr_prp_tb_access_tests.svh : write-only reads and counter clears
// =============================================================================

// ===========================================================================
// Reads of write-only registers
// ===========================================================================

task automatic test_regs_wo_read();
  logic [31:0] value;
  logic [31:0] events;
  logic [31:0] enabled;
  logic [31:0] template_status;
  int          read_in         [7];

  // staging words that a load would overwrite, and state that a command moves
  reg_write("CLS.KEY0", 32'hA5C3_5A3C);
  reg_write("SUB.STG_TAGS", 32'h0000_2B17);
  reg_read("PUB.EVENTS", events);
  reg_read("PUB.ENABLED_LO", enabled);
  reg_read("TX.TPL_STATUS", template_status);

  // every write-only register of the map, answered OKAY with zero
  read_in = '{default: 0};
  foreach (reg_access[name]) begin
    if (reg_access[name] != "WO") continue;
    axil_read(reg_instance(name, 0), value, AXI_RESP_OKAY);
    check(value == 0, $sformatf("write-only %s reads %08x", name, value));
    read_in[reg_window(name)]++;
  end
  for (int window = 0; window < 7; window++) begin
    if (read_in[window] == 0) $display("window %0d holds no write-only register", window);
    else $display("window %0d: %0d write-only registers read", window, read_in[window]);
  end

  // windows 0 (tbr_regs) and 3 (tbr_dd) have none; every other window has one
  check(read_in[0] == 0 && read_in[3] == 0, "write-only register in window 0 or 3");
  check(read_in[1] > 0 && read_in[2] > 0 && read_in[4] > 0 && read_in[5] > 0 && read_in[6] > 0,
        "a window with write-only registers was not read");

  // the reads acted on nothing
  reg_expect("CLS.KEY0", 32'hA5C3_5A3C);
  reg_expect("SUB.STG_TAGS", 32'h0000_2B17);
  reg_expect("PUB.EVENTS", events);
  reg_expect("PUB.ENABLED_LO", enabled);
  reg_expect("TX.TPL_STATUS", template_status);
endtask

// ===========================================================================
// Clears that meet counter events
// ===========================================================================

// One counter of each unit whose counters a write clears is tested: window 0
// DD_DISCARD_B, DD.DUPLICATE, SUB.CNT_OUT_OF_SEQ and TX.HOST_FRAMES. The
// counters of tbr_classify and tbr_gpub are read only and have no clear.
// A clearing write is driven so that it acts in the cycle of an event. The
// bound probes of dv/tb/tbr_count_probe.sv give the cycles of an earlier sign
// (a DD request, or the last beat of a host frame on AXI4-Stream), of the
// event and of the clear, and confirm that the two met.

localparam int SIGN_HOST_LAST = -1;
localparam int MEET_ROUNDS = 4;

realtime host_last_at;
gmii_rx_item meet_items[$];
int meet_tx_frames;

task automatic watch_host_last();
  forever begin
    @(posedge core_clk);
    if (host_tx_if.tvalid === 1'b1 && host_tx_if.tready === 1'b1 && host_tx_if.tlast === 1'b1) begin
      host_last_at = $realtime;
    end
  end
endtask

// whole core cycles between two edges
function automatic int core_cycles(realtime from, realtime to);
  return int'($floor((to - from) / (2.0 * CORE_HALF_NS) + 0.5));
endfunction

function automatic realtime sign_at(int source, int index);
  if (source == SIGN_HOST_LAST) return host_last_at;
  return probe_event_at[source][index];
endfunction

// the counter under test of each unit, its probe bit and its earlier sign
function automatic string meet_counter(int unit);
  case (unit)
    PROBE_REGS: return "DD_DISCARD_B";
    PROBE_DD:   return "DD.DUPLICATE";
    PROBE_GSUB: return "SUB.CNT_OUT_OF_SEQ";
    default:    return "TX.HOST_FRAMES";
  endcase
endfunction

function automatic int meet_bit(int unit);
  case (unit)
    PROBE_REGS: return 12 + 11;  // port B, counter 11
    PROBE_DD:   return 0;
    PROBE_GSUB: return 2;
    default:    return 10;
  endcase
endfunction

function automatic int meet_source(int unit);
  return unit == PROBE_TX ? SIGN_HOST_LAST : PROBE_DD_REQ;
endfunction

function automatic int meet_source_bit(int unit);
  return unit == PROBE_GSUB ? 0 : 1;
endfunction

function automatic realtime meet_sign(int unit);
  return sign_at(meet_source(unit), meet_source_bit(unit));
endfunction

// the count of the reference model, where it keeps one
function automatic longint meet_model(int unit);
  case (unit)
    PROBE_REGS: return model.counted("DD_DISCARD", 1);
    PROBE_DD:   return model.counted("DUPLICATE", -1);
    PROBE_GSUB: return model.supervision.counted("CNT_OUT_OF_SEQ");
    default:    return meet_tx_frames;
  endcase
endfunction

function automatic void meet_model_set(int unit, longint value);
  case (unit)
    PROBE_REGS: model.count["DD_DISCARD_B"] = value;
    PROBE_DD:   model.count["DUPLICATE"] = value;
    PROBE_GSUB: model.supervision.count["CNT_OUT_OF_SEQ"] = value;
    default:    meet_tx_frames = int'(value);
  endcase
endfunction

// Starts one frame that makes exactly one event of the unit's counter: the
// second copy of a PRP pair (window 0, DD), a GOOSE frame whose sqNum skips
// one (SUB), a host frame to LAN A (TX).
task automatic meet_start(int unit, int round);
  gmii_rx_item item_a;
  gmii_rx_item item_b;
  case (unit)
    PROBE_REGS, PROBE_DD: begin
      send_pair(300 + unit, 16'(round), 80, 1500.0, item_a, item_b);
      meet_items.push_back(item_a);
      meet_items.push_back(item_b);
    end
    PROBE_GSUB: begin
      item_a = make_item(goose_frame("sub_base", 9, 32'(2 * round + 2), 2000, 11'(round * 91)),
                         "out of sequence");
      rx_driver[0].push(item_a);
      meet_items.push_back(item_a);
    end
    default: begin
      host_send(ethernet(HOST_MAC, node_mac(620 + round), 16'h88B5, 90, 8'(round)), 2'b01);
      meet_tx_frames++;
    end
  endcase
endtask

task automatic meet_finish(int unit);
  if (unit == PROBE_TX) begin
    wait_tx_idle();
  end else begin
    while (meet_items.size() > 0) begin
      gmii_rx_item item;
      item = meet_items.pop_front();
      wait_item_done(item);
    end
    wait_ns(3000.0);
  end
endtask

// A write that clears the unit's counter, driven on a core edge; returns the
// cycles from that edge to the edge that ends the cycle in which it acts.
task automatic clear_timed(int unit, output int cycles);
  realtime       driven;
  logic    [1:0] response;
  string         name;
  name = meet_counter(unit);
  @(posedge core_clk);
  driven = $realtime;
  axil.write(reg_address(name), 32'hFFFF_FFFF, response, 4'hF, 1);
  check(response == AXI_RESP_OKAY, $sformatf("clear of %s answered %0d", name, response));
  check(probe_clear_at[unit][meet_bit(unit)] > driven, $sformatf(
        "stimulus: no clear of %s seen", name));
  cycles = core_cycles(driven, probe_clear_at[unit][meet_bit(unit)]);
endtask

// Waits for the sign of the next event and drives the clear so that it acts
// 'lead' cycles after the sign. Returns whether the clear acted in the
// cycle of the event.
task automatic clear_at_event(int unit, realtime since, int lead, int clear_cycles, output bit met);
  realtime           seen;
  int                delay;
  int unsigned       meets;
  int                waited;
  logic        [1:0] response;
  string             name;
  name   = meet_counter(unit);
  meets  = probe_meets[unit][meet_bit(unit)];
  met    = 0;
  waited = 0;
  forever begin
    @(posedge core_clk);
    if (meet_sign(unit) > since) break;
    waited++;
    if (waited > 200_000) $fatal(1, "no sign of an event of %s", name);
  end
  seen  = meet_sign(unit);
  delay = lead - clear_cycles - core_cycles(seen, $realtime);
  if (delay < 0) begin
    fail($sformatf(
         "stimulus: the sign of %s leads it by %0d cycles, too few for a clear", name, lead));
    return;
  end
  repeat (delay) @(posedge core_clk);
  axil.write(reg_address(name), 32'hFFFF_FFFF, response, 4'hF, 1);
  check(response == AXI_RESP_OKAY, $sformatf("clear of %s answered %0d", name, response));
  met = probe_meets[unit][meet_bit(unit)] == meets + 1;
endtask

// a clear with no event reads zero, and one event after it reads one
task automatic meet_restart(int unit, int round, output int clear_cycles);
  clear_timed(unit, clear_cycles);
  meet_model_set(unit, 0);
  reg_expect(meet_counter(unit), 0);
  meet_start(unit, round);
  meet_finish(unit);
  check(meet_model(unit) == 1, $sformatf(
        "stimulus: model holds %0d events of %s", meet_model(unit), meet_counter(unit)));
  reg_expect(meet_counter(unit), 1);
endtask

// The host path writes its buffer every second cycle, so the lead of a host
// frame's count over its last beat varies by one; the guess of the lead turns
// over the three values around the first one measured, and a clear that
// misses its event is repeated after the counter is brought back to one.
task automatic meet_unit(int unit);
  string   name;
  realtime since;
  realtime event_at;
  int      lead;
  int      clear_cycles;
  int      round;
  int      tries;
  int      met_count;
  int      guess;
  bit      met;
  longint  counted_before;
  int      offsets        [3] = '{0, -1, 1};
  name           = meet_counter(unit);

  // one event, to learn how far its sign leads it
  since          = $realtime;
  counted_before = meet_model(unit);
  meet_start(unit, 0);
  meet_finish(unit);
  check(meet_model(unit) == counted_before + 1, $sformatf(
        "stimulus: model counted %0d events of %s", meet_model(unit) - counted_before, name));
  reg_expect(name, 32'(meet_model(unit)));
  event_at = probe_event_at[unit][meet_bit(unit)];
  check(meet_sign(unit) > since && event_at > since, $sformatf(
        "stimulus: sign or event of %s not seen", name));
  lead = core_cycles(meet_sign(unit), event_at);
  meet_restart(unit, 1, clear_cycles);
  $display("%s: event %0d cycles after its sign, clear acting %0d cycles after its write", name,
           lead, clear_cycles);

  // clears in the cycle of an event: the counter goes from one to one
  round     = 2;
  tries     = 0;
  met_count = 0;
  guess     = 0;
  while (met_count < MEET_ROUNDS && tries < 4 * MEET_ROUNDS) begin
    tries++;
    since          = $realtime;
    counted_before = meet_model(unit);
    meet_start(unit, round++);
    clear_at_event(unit, since, lead + offsets[guess%3], clear_cycles, met);
    meet_finish(unit);
    check(meet_model(unit) == counted_before + 1, $sformatf(
          "stimulus: model counted %0d events of %s", meet_model(unit) - counted_before, name));
    if (met) begin
      met_count++;
      meet_model_set(unit, 1);
      reg_expect(name, 1);
    end else begin
      guess++;
      meet_restart(unit, round++, clear_cycles);
    end
  end
  $display("%s: %0d clears met their event in %0d tries", name, met_count, tries);
  check(met_count == MEET_ROUNDS, $sformatf(
        "stimulus: %0d of %0d clears of %s met their event", met_count, MEET_ROUNDS, name));
endtask

task automatic test_regs_clear_event();
  logic [15:0] position[32];

  fork
    watch_host_last();
  join_none

  // subscription of the GOOSE frames, primed with a first frame
  foreach (position[index]) position[index] = '0;
  for (int index = 0; index < 8; index++) position[index] = 16'(index);
  sub_setup(SUB_INDEX, {48'h01_0C_CD_01_20_01, 16'h0, 16'h0, 16'h2001, 16'h0}, {
            48'hFFFF_FFFF_FFFF, 16'h0, 16'h0, 16'hFFFF, 16'h0}, 8, position);
  meet_items.push_back(make_item(goose_frame("sub_base", 9, 0, 2000, 11'h155), "first"));
  rx_driver[0].push(meet_items[0]);
  meet_finish(PROBE_GSUB);
  lans_up(2'b01);
  meet_tx_frames = 0;

  meet_unit(PROBE_REGS);
  meet_unit(PROBE_DD);
  meet_unit(PROBE_GSUB);
  meet_unit(PROBE_TX);

  // the counters without a clear keep their counts when written
  reg_expect("CLS.SUB_COUNT", model.counted("CLS_SUB", -1));
  reg_write("CLS.SUB_COUNT", 32'h0, AXI_RESP_SLVERR);
  reg_expect("CLS.SUB_COUNT", model.counted("CLS_SUB", -1));
  check(model.counted("CLS_SUB", -1) > 0, "stimulus: no subscription match counted");

  check_sub_counters();
endtask
