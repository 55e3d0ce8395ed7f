// =============================================================================
// tbr_prp_tb_sub3_tests.svh : event queue bursts, counter clears, element ends
// =============================================================================

// ===========================================================================
// Output watch
// ===========================================================================

// Every change of a subscription's dataset or quality is one operation of the
// commit pipeline, and every such operation pushes one event. The order of
// the changes at the ports is therefore the order of the pushes. The cause
// follows from the new quality: valid after a frame, expired after an expiry,
// and all zero after a configuration commit.

typedef struct packed {
  logic [6:0]  sub;
  logic [1:0]  cause;
  logic [2:0]  quality;
  logic [31:0] dataset;
  logic [63:0] cycle;
} out_change_t;

localparam logic [1:0] CAUSE_UNKNOWN = 2'd3;

bit                                     out_watch;
longint                                 out_cycle;
out_change_t                            out_changes   [$];
int                                     out_shared;
logic        [SUB_N-1:0][ MEMBER_N-1:0] out_data_q;
logic        [SUB_N-1:0][QUALITY_W-1:0] out_quality_q;

always @(posedge core_clk) begin
  out_cycle++;
  if (out_watch && core_rst_n === 1'b1
      && (sub_data !== out_data_q || sub_quality !== out_quality_q)) begin
    int changed;
    changed = 0;
    for (int sub = 0; sub < SUB_N; sub++) begin
      if (sub_data[sub] !== out_data_q[sub] || sub_quality[sub] !== out_quality_q[sub]) begin
        out_change_t change;
        change.sub     = 7'(sub);
        change.quality = sub_quality[sub];
        change.dataset = sub_data[sub];
        change.cycle   = 64'(out_cycle);
        if (sub_quality[sub][0]) change.cause = 2'd0;
        else if (sub_quality[sub][1]) change.cause = 2'd1;
        else if (sub_quality[sub] == 0 && sub_data[sub] == 0) change.cause = 2'd2;
        else change.cause = CAUSE_UNKNOWN;
        out_changes.push_back(change);
        changed++;
      end
    end
    if (changed > 1) out_shared++;
  end
  out_data_q    = sub_data;
  out_quality_q = sub_quality;
end

// the index of the first change of a subscription at or after 'from', or -1
function automatic int change_of(int sub, int from, int cause = -1);
  for (int index = from; index < out_changes.size(); index++) begin
    if (out_changes[index].sub == sub && (cause < 0 || out_changes[index].cause == cause)) begin
      return index;
    end
  end
  return -1;
endfunction

function automatic int changes_of_cause(int from, int cause, int first_sub, int count);
  int found;
  found = 0;
  for (int index = from; index < out_changes.size(); index++) begin
    if (out_changes[index].cause == cause && out_changes[index].sub >= first_sub
        && out_changes[index].sub < first_sub + count) begin
      found++;
    end
  end
  return found;
endfunction

// ===========================================================================
// Reference model events by subscription
// ===========================================================================

sub_event model_events [128][$];
int       out_compared;

function automatic void model_collect();
  while (model.supervision.events.size() > 0) begin
    sub_event item;
    item = model.supervision.events.pop_front();
    model_events[item.sub].push_back(item);
  end
endfunction

// Each change at the ports against the model's events of its subscription,
// in order; the model has no account of the order between subscriptions.
task automatic compare_changes_with_model(string when);
  int mismatches;
  model_collect();
  mismatches = 0;
  while (out_compared < out_changes.size()) begin
    out_change_t change;
    sub_event    item;
    change = out_changes[out_compared++];
    if (model_events[change.sub].size() == 0) begin
      mismatches++;
      fail($sformatf(
           "%s: subscription %0d changed to quality %0d data %08x, model has no event",
           when,
           change.sub,
           change.quality,
           change.dataset
           ));
      continue;
    end
    item = model_events[change.sub].pop_front();
    if (change.cause != item.cause || change.quality != item.quality
        || change.dataset != item.dataset) begin
      mismatches++;
      fail($sformatf(
           "%s: subscription %0d changed with cause %0d quality %0d data %08x, model %0d %0d %08x",
           when,
           change.sub,
           change.cause,
           change.quality,
           change.dataset,
           item.cause,
           item.quality,
           item.dataset
           ));
    end
  end
  for (int sub = 0; sub < 128; sub++) begin
    if (model_events[sub].size() != 0) begin
      mismatches++;
      fail($sformatf(
           "%s: %0d model events of subscription %0d never seen at the outputs",
           when,
           model_events[sub].size(),
           sub
           ));
      model_events[sub].delete();
    end
  end
  check(mismatches == 0, $sformatf("%s: output changes against the model", when));
endtask

// ===========================================================================
// Event queue against the output changes
// ===========================================================================

// evq_next is the first change neither read from the queue nor dropped
int     evq_next;
int     evq_dropped;
longint evq_stamp_cycle[$];
longint evq_stamp_ns   [$];

function automatic bit entry_is(out_change_t change, logic [31:0] word0, logic [31:0] word1,
                                bit whole);
  return word0[31] && word0[6:0] == change.sub && word0[17:16] == change.cause
      && word0[26:24] == change.quality && (!whole || word1 == change.dataset);
endfunction

// one entry read from the queue; up to 'skip' changes before it may have
// been dropped
task automatic evq_expect(logic [31:0] word[4], bit whole, int skip, string when);
  int found;

  // changes of two subscriptions in one cycle have no order at the ports
  for (
      int index = evq_next + 1;
      index < out_changes.size() && out_changes[index].cycle == out_changes[evq_next].cycle;
      index++
  ) begin
    if (entry_is(out_changes[index], word[0], word[1], whole)) begin
      out_change_t change;
      change                = out_changes[index];
      out_changes[index]    = out_changes[evq_next];
      out_changes[evq_next] = change;
      break;
    end
  end

  found = -1;
  for (int index = evq_next; index < out_changes.size() && index <= evq_next + skip; index++) begin
    if (entry_is(out_changes[index], word[0], word[1], whole)) begin
      found = index;
      break;
    end
  end
  if (found < 0) begin
    string next;
    next = evq_next < out_changes.size() ? $sformatf(
        "subscription %0d cause %0d quality %0d data %08x",
        out_changes[evq_next].sub,
        out_changes[evq_next].cause,
        out_changes[evq_next].quality,
        out_changes[evq_next].dataset
    ) : "none";
    check(0, $sformatf(
          "%s: entry %08x %08x, next change %s (%0d drops allowed)",
          when,
          word[0],
          word[1],
          next,
          skip
          ));
    return;
  end
  check(1, "");
  evq_dropped += found - evq_next;
  evq_next = found + 1;
  if (whole && word[0][17:16] != 2'd0) begin
    evq_stamp_cycle.push_back(longint'(out_changes[found].cycle));
    evq_stamp_ns.push_back(longint'(word[3]) * 64'd1_000_000_000 + longint'(word[2][29:0]));
  end
endtask

task automatic evq_pop(output logic [31:0] word[4], input bit whole);
  word[1] = '0;
  word[2] = '0;
  word[3] = '0;
  reg_read("SUB.EVQ_ENTRY0", word[0]);
  if (!whole) return;
  reg_read("SUB.EVQ_ENTRY1", word[1]);
  reg_read("SUB.EVQ_ENTRY2", word[2]);
  reg_read("SUB.EVQ_ENTRY3", word[3]);
endtask

// reads 'count' entries, each the next change with at most 'skip' drops
task automatic evq_drain(int count, int skip, string when);
  logic [31:0] word[4];
  for (int index = 0; index < count; index++) begin
    evq_pop(word, 1);
    evq_expect(word, 1, skip, when);
  end
endtask

task automatic evq_expect_status(int entries, bit overflow, string when);
  logic [31:0] status;
  reg_read("SUB.EVQ_STATUS", status);
  check(
      status == {23'h0, overflow, 2'b00, 6'(entries)}, $sformatf(
      "%s: EVQ_STATUS %08x, expected %0d entries and overflow %0b", when, status, entries, overflow
      ));
endtask

task automatic evq_expect_empty(string when);
  logic [31:0] word[4];
  evq_pop(word, 1);
  check(
      word[0] == 0 && word[1] == 0 && word[2] == 0 && word[3] == 0, $sformatf(
      "%s: entry %08x %08x %08x %08x from an empty queue", when, word[0], word[1], word[2], word[3]
      ));
endtask

task automatic evq_irq_expect(bit want, string when);
  repeat (4) @(posedge core_clk);
  check(irq === want, $sformatf("%s: o_irq %b, expected %0b", when, irq, want));
endtask

// PTP time advances by the nominal rate every cycle, so stamps taken by the
// pipeline differ by the cycles between their changes
task automatic evq_check_stamps(string when);
  for (int index = 1; index < evq_stamp_ns.size(); index++) begin
    real want;
    real got;
    want = real'(evq_stamp_cycle[index] - evq_stamp_cycle[0]) * 2.0 * CORE_HALF_NS;
    got  = real'(evq_stamp_ns[index] - evq_stamp_ns[0]);
    check(got - want <= 1.5 && want - got <= 1.5, $sformatf(
          "%s: expiry or configuration stamp %0d is %0.1f ns after the first, the cycles give %0.1f",
          when,
          index,
          got,
          want
          ));
  end
  evq_stamp_ns.delete();
  evq_stamp_cycle.delete();
endtask

// ===========================================================================
// Expiry groups
// ===========================================================================

localparam int WALKER_SUB_A = 100;
localparam int WALKER_SUB_B = 101;
localparam int CONFIG_SUB = 102;
localparam logic [31:0] RATE_SLOW_FRAC = 32'h0400_0000;  // 1/64 ns per cycle
localparam logic [31:0] RATE_NOMINAL_FRAC = 32'hBD37_A6F5;

real         core_period_ns = 2.0 * CORE_HALF_NS;
logic [15:0] group_positions                     [ 32];
real         commit_after_end_ns;
real         config_after_write_ns;
int          group_round;
logic [31:0] group_stnum                         [128];

function automatic bytes_t group_frame(int sub, logic [31:0] tal, logic [10:0] booleans);
  group_stnum[sub]++;
  return sub_frame(sub, group_stnum[sub], 0, tal, booleans, 0, 0, 0);
endfunction

// A reader that pops and checks entries while frames flow, until told to stop
// and the queue is empty.
bit reader_stop;

task automatic reader_run(string when);
  logic [31:0] word[4];
  forever begin
    evq_pop(word, 1);
    if (!word[0][31]) begin
      if (reader_stop) break;
      repeat (8) @(posedge core_clk);
      continue;
    end
    evq_expect(word, 1, 0, when);
  end
endtask

// Frames of subscriptions first to first + count - 1 on alternate ports, all
// ending within one microsecond of monotonic time, which runs at 1/64 of its
// rate meanwhile, so every deadline falls on the same tick and one visit of
// the wheel expires them all. With 'read' set a reader drains the queue as
// the frames commit.
task automatic group_build(int first, int count, bit read, string when);
  real         boundary;
  realtime     start;
  gmii_rx_item items    [$];
  clk_rate(0, RATE_SLOW_FRAC);
  boundary = ($floor(model.clock.mono_at($realtime) / 1000.0) + 1.0) * 1000.0;
  start    = model.clock.sim_at(boundary + 30.0);
  if (read) begin
    reader_stop = 0;
    fork
      reader_run(when);
    join_none
  end
  for (int index = 0; index < count; index++) begin
    gmii_rx_item item;
    int          sub;
    sub             = first + index;
    item            = make_item(group_frame(sub, 1, 11'(rng.next32())), "group");
    item.not_before = start;
    rx_driver[sub%2].push(item);
    items.push_back(item);
  end
  foreach (items[index]) wait_item_done(items[index], 1.0e6);
  wait_ns(1000.0);
  check(model.clock.mono_at($realtime) < boundary + 970.0, $sformatf(
        "stimulus: %s took more than one slow microsecond", when));
  clk_rate(1, RATE_NOMINAL_FRAC);
  for (int sub = first; sub < first + count; sub++) begin
    check(
        model.supervision.subs[sub].running
          && model.supervision.subs[sub].deadline_us == model.supervision.subs[first].deadline_us
          && model.supervision.subs[sub].deadline_late_us
          == model.supervision.subs[first].deadline_us,
        $sformatf("stimulus: %s, subscription %0d has its own deadline", when, sub));
  end
  if (read) begin
    wait_ns(3000.0);
    // the reader ends on its next empty read
    reader_stop = 1;
    while (evq_next < out_changes.size()) @(posedge core_clk);
    wait_ns(200.0);
  end
endtask

// The frame-to-output latency of one port, and the write-to-output latency
// of a configuration commit, for placing both inside a visit of the wheel.
task automatic group_calibrate();
  gmii_rx_item item;
  int          from;
  realtime     written;
  from = out_changes.size();
  item = make_item(group_frame(WALKER_SUB_A, 2000, 11'h2A5), "calibration");
  rx_driver[0].push(item);
  wait_item_done(item);
  wait_ns(1000.0);
  from = change_of(WALKER_SUB_A, from);
  check(from >= 0, "calibration frame changed nothing");
  if (from < 0) return;
  commit_after_end_ns = ($realtime - real'(out_cycle - longint'(out_changes[from].cycle))
                         * core_period_ns) - item.t_end;

  // a configuration commit of a subscription with a valid state
  item = make_item(group_frame(CONFIG_SUB, 2000, 11'h15A), "calibration");
  rx_driver[1].push(item);
  wait_item_done(item);
  wait_ns(1000.0);
  sub_stage(11, group_positions, 1);
  from = out_changes.size();
  @(posedge core_clk);
  written = $realtime;
  sub_commit(CONFIG_SUB, 11, group_positions, 1);
  wait_ns(200.0);
  from = change_of(CONFIG_SUB, from, 2);
  check(from >= 0, "calibration commit changed nothing");
  if (from < 0) return;
  config_after_write_ns = ($realtime - real'(out_cycle - longint'(out_changes[from].cycle))
                           * core_period_ns) - written;
  $display("frame end to outputs %0.1f ns, commit write to outputs %0.1f ns", commit_after_end_ns,
           config_after_write_ns);
endtask

// Around the tick of the group's deadline: frames of two other subscriptions
// end on both ports together so that they commit 'frame_cycles' after the
// tick, and a configuration commit lands 'config_cycles' after it.
realtime visit_tick;
int      visit_from;

task automatic group_visit_start(int first, int frame_cycles, int config_cycles);
  gmii_rx_item item_a;
  gmii_rx_item item_b;
  realtime     start;
  realtime     wire_ns;
  bytes_t      frame_a;
  bytes_t      frame_b;

  // the commit needs a state to reset, so the subscription gets a frame first
  if (sub_quality[CONFIG_SUB] == 0) begin
    gmii_rx_item item;
    item = make_item(group_frame(CONFIG_SUB, 2000, 11'(rng.next32() | 1)), "config sub");
    rx_driver[0].push(item);
    wait_item_done(item);
  end

  visit_tick = model.supervision.expiry_time(first);
  check(visit_tick > $realtime + 20000.0, "stimulus: the visit is too close to be arranged");
  frame_a = group_frame(WALKER_SUB_A, 2000, 11'(rng.next32()));
  frame_b = group_frame(WALKER_SUB_B, 2000, 11'(rng.next32()));
  wire_ns = real'(8 + frame_a.size()) * 2.0 * GMII_HALF_NS;
  start = visit_tick + real'(frame_cycles) * core_period_ns - commit_after_end_ns - wire_ns;
  item_a = make_item(frame_a, "visit A");
  item_b = make_item(frame_b, "visit B");
  item_a.not_before = start;
  item_b.not_before = start;
  rx_driver[0].push(item_a);
  rx_driver[1].push(item_b);

  sub_stage(11, group_positions, 1);
  fork
    begin
      realtime when;
      when = visit_tick + real'(config_cycles) * core_period_ns - config_after_write_ns;
      wait_ns(when - $realtime);
      sub_commit(CONFIG_SUB, 11, group_positions, 1);
    end
  join_none
  if (visit_tick - 5000.0 > $realtime) wait_ns(visit_tick - 5000.0 - $realtime);
  visit_from = out_changes.size();
  evq_stamp_ns.delete();
  evq_stamp_cycle.delete();
endtask

// after the visit: the model's expiries, and where the other commits landed
int visit_frames_inside;
int visit_configs_inside;
int visit_same_cycle;

task automatic group_visit_end(int first, int count, string when);
  longint first_cycle;
  longint last_cycle;
  int     from;
  while ($realtime < visit_tick + 3000.0) @(posedge core_clk);
  model.supervision.expire_until($realtime);
  first_cycle = -1;
  last_cycle  = -1;
  for (int index = visit_from; index < out_changes.size(); index++) begin
    if (out_changes[index].cause == 1 && out_changes[index].sub >= first
        && out_changes[index].sub < first + count) begin
      if (first_cycle < 0) first_cycle = longint'(out_changes[index].cycle);
      last_cycle = longint'(out_changes[index].cycle);
    end
  end
  check(changes_of_cause(visit_from, 1, first, count) == count, $sformatf(
        "%s: %0d of %0d expiries seen", when, changes_of_cause(visit_from, 1, first, count), count
        ));
  for (int index = visit_from; index < out_changes.size(); index++) begin
    longint at;
    at = longint'(out_changes[index].cycle);
    if (at < first_cycle || at > last_cycle) continue;
    if (out_changes[index].sub == WALKER_SUB_A || out_changes[index].sub == WALKER_SUB_B) begin
      visit_frames_inside++;
    end
    if (out_changes[index].sub == CONFIG_SUB) visit_configs_inside++;
  end
  begin
    int index_a;
    int index_b;
    index_a = change_of(WALKER_SUB_A, visit_from);
    index_b = change_of(WALKER_SUB_B, visit_from);
    if (index_a >= 0 && index_b >= 0
        && out_changes[index_b].cycle == out_changes[index_a].cycle + 1) begin
      visit_same_cycle++;
    end
  end
  $display("%s: expiries in cycles %0d to %0d, %0d changes in all", when, first_cycle, last_cycle,
           out_changes.size() - visit_from);
  for (int index = visit_from; index < out_changes.size(); index++) begin
    if (out_changes[index].cause != 1) begin
      $display("  subscription %0d cause %0d at cycle %0d", out_changes[index].sub,
               out_changes[index].cause, out_changes[index].cycle);
    end
  end
  compare_changes_with_model(when);
endtask

// ===========================================================================
// Change-event queue under a burst from both walkers, a configuration
// commit and the wheel
// ===========================================================================

task automatic test_sub_evq_burst();
  logic [31:0] word   [4];
  int          pushed;
  int          pops;
  int          offsets[4] [2] = '{'{20, 8}, '{4, 30}, '{40, 16}, '{12, 50}};

  model.supervision.depth = 1 << 30;

  // GOOSE frames stay off the host ring, whose stamps hold their bounds only
  // near the nominal rate
  cls_write_entry(CLS_TABLE_CLASS, 0, {GOOSE_GROUP, 64'h0}, {48'hFFFF_FFFF_FFFF, 64'h0}, 1, 0);
  base_positions(group_positions);
  reg_write("IRQ_ENABLE", 32'h0000_0004);
  for (int sub = 0; sub < 64; sub++) sub_config_base(sub);
  sub_config_base(WALKER_SUB_A);
  sub_config_base(WALKER_SUB_B);
  sub_config_base(CONFIG_SUB);
  foreach (group_stnum[index]) group_stnum[index] = 0;
  evq_expect_status(0, 0, "after configuration");
  out_watch    = 1;
  out_compared = 0;
  evq_next     = 0;
  repeat (2) @(posedge core_clk);
  group_calibrate();
  evq_drain(out_changes.size(), 0, "calibration");
  evq_expect_empty("after the calibration");

  // 40 expiries with nobody reading: the first 32 operations of the visit
  // stay, the rest are dropped and set the overflow flag
  group_build(0, 40, 1, "build of 40, read meanwhile");
  evq_expect_status(0, 0, "after a build read meanwhile");
  group_visit_start(0, offsets[0][0], offsets[0][1]);
  group_visit_end(0, 40, "visit of 40");
  pushed = out_changes.size() - evq_next;
  check(pushed > 32, $sformatf("stimulus: %0d operations in the visit of 40", pushed));
  evq_expect_status(32, 1, "after the visit of 40");
  evq_irq_expect(1, "full queue");
  evq_drain(32, 0, "visit of 40");
  evq_next = out_changes.size();
  evq_check_stamps("visit of 40");
  evq_expect_empty("after the visit of 40");
  evq_expect_status(0, 1, "emptied after the visit of 40");
  evq_irq_expect(1, "empty queue with overflow");
  reg_write("SUB.EVQ_STATUS", 32'h0000_0100);
  evq_expect_status(0, 0, "overflow cleared");
  evq_irq_expect(0, "empty queue, overflow cleared");

  // 28 expiries while a reader pops: every operation is read, none dropped
  group_build(0, 28, 1, "build of 28, read meanwhile");
  group_visit_start(0, offsets[1][0], offsets[1][1]);
  reader_stop = 0;
  fork
    reader_run("visit of 28, read meanwhile");
  join_none
  group_visit_end(0, 28, "visit of 28");
  reader_stop = 1;
  while (evq_next < out_changes.size()) @(posedge core_clk);
  wait_ns(500.0);
  evq_check_stamps("visit of 28");
  evq_expect_status(0, 0, "after the visit of 28 read meanwhile");
  check(evq_dropped == 0, "events dropped with a reader keeping up");

  // a full queue at the visit of 64: each pop during the burst lets exactly
  // one later push in
  group_build(0, 64, 0, "build of 64");
  evq_expect_status(32, 1, "after the build of 64");
  group_visit_start(0, offsets[2][0], offsets[2][1]);
  while (changes_of_cause(visit_from, 1, 0, 64) == 0) @(posedge core_clk);
  pops = 0;
  while (changes_of_cause(
      visit_from, 1, 0, 64
  ) < 48) begin
    evq_pop(word, 0);
    evq_expect(word, 0, 0, "pop during the visit of 64");
    pops++;
  end
  group_visit_end(0, 64, "visit of 64");
  $display("%0d pops during the burst", pops);
  check(pops >= 2, "stimulus: fewer than two pops during the burst");
  evq_expect_status(32, 1, "after the visit of 64 with pops");
  evq_drain(32 - pops, 0, "entries of the build of 64 after the pops");
  evq_drain(pops, out_changes.size(), "entries that the pops let in");
  evq_next = out_changes.size();
  evq_check_stamps("visit of 64 with pops");
  evq_expect_empty("after the visit of 64 with pops");
  reg_write("SUB.EVQ_STATUS", 32'h0000_0100);

  // a clear of the overflow flag while pushes are dropped leaves it set
  group_build(0, 64, 0, "second build of 64");
  evq_expect_status(32, 1, "after the second build of 64");
  reg_write("SUB.EVQ_STATUS", 32'h0000_0100);
  evq_expect_status(32, 0, "full queue, overflow cleared");
  evq_irq_expect(1, "full queue without overflow");
  group_visit_start(0, offsets[3][0], offsets[3][1]);
  while (changes_of_cause(visit_from, 1, 0, 64) == 0) @(posedge core_clk);
  reg_write("SUB.EVQ_STATUS", 32'h0000_0100);
  check(changes_of_cause(visit_from, 1, 0, 64) <= 48,
        "stimulus: the clear came too late in the burst");
  group_visit_end(0, 64, "second visit of 64");
  evq_expect_status(32, 1, "after a clear during the drops");
  reg_write("SUB.EVQ_STATUS", 32'h0000_0100);
  evq_expect_status(32, 0, "after a clear behind the drops");
  evq_drain(32, 0, "entries of the second build of 64");
  evq_next = out_changes.size();
  evq_expect_empty("after the second visit of 64");
  evq_irq_expect(0, "at the end");

  $display("frame commits inside a visit %0d, configuration commits %0d, port pairs %0d",
           visit_frames_inside, visit_configs_inside, visit_same_cycle);
  $display("cycles with two subscriptions changing %0d", out_shared);
  check(visit_frames_inside >= 2 && visit_configs_inside >= 1,
        "stimulus: no frame or configuration commit landed inside a visit");
  check(visit_same_cycle >= 2, "stimulus: the two ports never committed in one cycle");
  check(model.supervision.counted("CNT_EXPIRED") == 40 + 28 + 64 + 64,
        "stimulus: the model expired other counts");
  check_all_subs(1);
  check_sub_counters();
  out_watch = 0;
endtask

// ===========================================================================
// BER builder
// ===========================================================================

// length octets of 'length': form 0 is the short form below 0x80 and the
// fewest long-form octets above, forms 1 to 4 the long form with that many
function automatic bytes_t ber_length(int length, int form);
  bytes_t octets;
  int     count;
  if (form == 0 && length < 'h80) begin
    octets.push_back(8'(length));
    return octets;
  end
  count = form;
  if (count == 0) count = length < 'h100 ? 1 : (length < 'h10000 ? 2 : 3);
  octets.push_back(8'h80 | 8'(count));
  for (int index = count - 1; index >= 0; index--) octets.push_back(8'(length >> (8 * index)));
  return octets;
endfunction

// an element whose length field says 'value' plus 'extra' bytes
function automatic bytes_t ber_tlv(logic [7:0] tag, bytes_t value, int form = 0, int extra = 0);
  bytes_t element;
  element.push_back(tag);
  element = {element, ber_length(value.size() + extra, form), value};
  return element;
endfunction

function automatic bytes_t ber_bool(bit value);
  bytes_t contents;
  contents.push_back(value ? 8'hFF : 8'h00);
  return ber_tlv(8'h83, contents);
endfunction

// an unsigned integer in at least 'octets' contents octets, with leading
// zero octets where more are asked for than the value needs
function automatic bytes_t ber_uint(logic [7:0] tag, logic [31:0] value, int octets = 0);
  bytes_t contents;
  int     fewest;
  fewest = 1;
  while (fewest < 5 && (value >> (8 * fewest - 1)) != 0) fewest++;
  if (octets < fewest) octets = fewest;
  for (int index = octets - 1; index >= 0; index--) begin
    contents.push_back(index >= 4 ? 8'h00 : 8'(value >> (8 * index)));
  end
  return ber_tlv(tag, contents);
endfunction

function automatic bytes_t ber_empty(logic [7:0] tag);
  bytes_t none;
  return ber_tlv(tag, none);
endfunction

// ===========================================================================
// Element ends at the end of the frame
// ===========================================================================

// Each shape ends the dataset, and with it the PDU and the frame's last byte
// before the FCS, with a different stack of element ends. Shape s belongs to
// subscription ENDS_SUB + s, whose members are element 0 and the members of
// the tail, which starts at element 1 + s % 3 behind 'fillers' skipped ones.
localparam int ENDS_SUB = 20;
localparam int ENDS_SHAPES = 9;

typedef enum int {
  FAULT_NONE,
  FAULT_PDU_LONG,    // the PDU ends 1 to 4 bytes past the FCS start
  FAULT_DATA_LONG,   // the dataset ends past the PDU
  FAULT_TAIL_LONG,   // the last element of the dataset ends past it
  FAULT_LONE_TAG,    // the dataset's last byte is an identifier alone
  FAULT_PDU_SHORT,   // the PDU ends one byte early, inside the dataset
  FAULT_MEMBER_WIDE  // the last member has two contents octets
} ends_fault_e;

function automatic int ends_fillers(int shape);
  return 1 + shape % 3;
endfunction

// true when the shape's last element is a constructed one
function automatic bit ends_tail_constructed(int shape);
  return shape inside {1, 2, 4, 7, 8};
endfunction

function automatic int ends_members(int shape);
  return shape inside {5, 8} ? 3 : 2;
endfunction

function automatic void ends_positions(int shape, output logic [15:0] position[32]);
  int tail;
  tail = 1 + ends_fillers(shape);
  foreach (position[index]) position[index] = '0;
  position[0] = 16'd0;
  case (shape)
    0, 6:    position[1] = 16'(tail);
    7:       position[1] = {1'b1, 7'd1, 8'(tail)};
    default: position[1] = {1'b1, 7'd0, 8'(tail)};
  endcase
  if (shape == 5) position[2] = 16'(tail + 1);
  if (shape == 8) position[2] = {1'b1, 7'd1, 8'(tail)};
endfunction

// the dataset's tail; 'forms' gives the length form of constructed elements
function automatic bytes_t ends_tail(int shape, logic [2:0] bits, int form, ends_fault_e fault);
  bytes_t tail;
  bytes_t inner;
  bytes_t last;
  int     extra;
  extra = (fault == FAULT_TAIL_LONG) ? 1 : 0;
  if (fault == FAULT_MEMBER_WIDE) begin
    bytes_t wide;
    wide.push_back(8'h00);
    wide.push_back(bits[ends_members(shape)-1] ? 8'hFF : 8'h00);
    last = ber_tlv(8'h83, wide);
  end else last = ber_bool(bits[ends_members(shape)-1]);
  case (shape)
    // bool
    0: tail = last;
    // struct { bool }
    1: tail = ber_tlv(8'hA2, last, form, extra);
    // struct { bool, struct { bool } }
    2: begin
      inner = {last, ber_tlv(8'hA2, ber_bool(1), form)};
      tail  = ber_tlv(8'hA2, inner, form, extra);
    end
    // struct { bool }, empty bit string
    3: tail = {ber_tlv(8'hA2, last, form), ber_empty(8'h84)};
    // struct { bool, empty struct }
    4: begin
      inner = {last, ber_empty(8'hA2)};
      tail  = ber_tlv(8'hA2, inner, form, extra);
    end
    // struct { bool }, bool
    5: tail = {ber_tlv(8'hA2, ber_bool(bits[1]), form), last};
    // bool, empty struct, empty struct
    6: tail = {last, ber_empty(8'hA2), ber_empty(8'hA2)};
    // struct { int, bool }, struct { struct { empty struct } }
    7: begin
      inner = {ber_uint(8'h85, 7), last};
      tail  = ber_tlv(8'hA2, inner, form);
      inner = ber_tlv(8'hA2, ber_empty(8'hA2), form);
      tail  = {tail, ber_tlv(8'hA2, inner, form, extra)};
    end
    // struct { bool, bool }
    default: begin
      inner = {ber_bool(bits[1]), last};
      tail  = ber_tlv(8'hA2, inner, form, extra);
    end
  endcase
  return tail;
endfunction

// A GOOSE frame of shape 'shape' with the FCS; 'pad' lengthens the control
// block reference so that the PDU ends in every byte lane of the last word.
function automatic bytes_t ends_frame(int shape, logic [31:0] stnum, logic [2:0] bits,
                                      ends_fault_e fault, int pad, int pdu_form, int data_form,
                                      int tail_form, int integer_octets, bit vlan, int sub);
  bytes_t frame;
  bytes_t data;
  bytes_t body;
  bytes_t pdu;
  bytes_t reference;
  int     pdu_extra;

  // dataset: member 0, skipped fillers, the tail
  data = ber_bool(bits[0]);
  for (int index = 0; index < ends_fillers(shape); index++) begin
    case ((index + shape) % 3)
      0:       data = {data, ber_uint(8'h85, 32'(index * 77), 0)};
      1: begin
        bytes_t bits_value;
        bits_value = '{8'h03, 8'hA5, 8'h00};
        data       = {data, ber_tlv(8'h84, bits_value)};
      end
      default: data = {data, ber_tlv(8'hA2, ber_bool(1), tail_form)};
    endcase
  end
  data = {data, ends_tail(shape, bits, tail_form, fault)};
  if (fault == FAULT_LONE_TAG) data.push_back(8'h83);

  for (int index = 0; index < 12 + pad; index++) reference.push_back(8'h41 + 8'(index % 26));
  body = {
    ber_tlv(8'h80, reference),
    ber_uint(8'h81, 2000, integer_octets > 2 ? integer_octets : 2),
    ber_uint(8'h85, stnum, integer_octets),
    ber_uint(8'h86, 0, integer_octets),
    ber_tlv(8'hAB, data, data_form, fault == FAULT_DATA_LONG ? 1 : 0)
  };
  pdu_extra = 0;
  if (fault == FAULT_PDU_LONG) pdu_extra = 1 + int'(stnum % 4);
  if (fault == FAULT_PDU_SHORT) pdu_extra = -1;
  pdu   = ber_tlv(8'h61, body, pdu_form, pdu_extra);

  frame = ethernet(GOOSE_GROUP, node_mac(720 + sub), 16'h88B8, 8);
  if (vlan) begin
    bytes_t tag;
    tag   = '{8'h81, 8'h00, 8'h40, 8'h05};
    frame = {frame[0:11], tag, frame[12:$]};
  end
  put16(frame, vlan ? 18 : 14, sub_appid(sub));
  put16(frame, vlan ? 20 : 16, 16'(8 + pdu.size()));
  put16(frame, vlan ? 22 : 18, 16'h0);
  put16(frame, vlan ? 24 : 20, 16'h0);
  frame = {frame, pdu};
  return append_fcs(frame);
endfunction

function automatic string ends_fault_name(ends_fault_e fault);
  case (fault)
    FAULT_NONE:      return "good";
    FAULT_PDU_LONG:  return "PDU past the FCS start";
    FAULT_DATA_LONG: return "dataset past the PDU";
    FAULT_TAIL_LONG: return "last element past the dataset";
    FAULT_LONE_TAG:  return "identifier alone at the dataset end";
    FAULT_PDU_SHORT: return "PDU one byte short";
    default:         return "last member two octets";
  endcase
endfunction

// the outcome the specification gives each fault
function automatic walk_outcome_e ends_outcome(ends_fault_e fault);
  case (fault)
    FAULT_NONE:     return WALK_GOOD;
    FAULT_PDU_LONG: return WALK_CUT_OFF;
    default:        return WALK_MALFORMED;
  endcase
endfunction

task automatic ends_check_sub(int sub, string what);
  sub_state state;
  state = model.supervision.subs[sub];
  check(sub_data[sub] === state.dataset && sub_quality[sub] === state.quality, $sformatf(
        "%s: subscription %0d outputs %08x %0d, model %08x %0d",
        what,
        sub,
        sub_data[sub],
        sub_quality[sub],
        state.dataset,
        state.quality
        ));
endtask

task automatic test_sub_element_ends();
  logic [31:0] stnum  [ENDS_SHAPES];
  int          lanes  [          4];
  int          counted[          3];
  int          rounds;

  for (int shape = 0; shape < ENDS_SHAPES; shape++) begin
    logic [15:0] position[32];
    ends_positions(shape, position);
    sub_setup(ENDS_SUB + shape, {GOOSE_GROUP, 16'h0, 16'h0, sub_appid(ENDS_SUB + shape), 16'h0}, {
              48'hFFFF_FFFF_FFFF, 16'h0, 16'h0, 16'hFFFF, 16'h0}, ends_members(shape), position);
    stnum[shape] = 100;
  end
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 32;

  // each round sends every shape once, two shapes at a time on the two ports
  for (int round = 0; round < rounds; round++) begin
    for (int shape = 0; shape < ENDS_SHAPES; shape += 2) begin
      gmii_rx_item items[2];
      string       what [2];
      for (int port = 0; port < 2 && shape + port < ENDS_SHAPES; port++) begin
        int                this_shape;
        int                sub;
        ends_fault_e       fault;
        bytes_t            frame;
        walk_result        result;
        logic        [2:0] bits;
        int                pdu_end;
        this_shape = shape + port;
        sub        = ENDS_SUB + this_shape;

        // two frames in three are good; the faults take turns
        fault      = FAULT_NONE;
        if ((round + this_shape) % 3 == 2) begin
          fault = ends_fault_e'(1 + (round + this_shape / 3) % 6);
          if (fault == FAULT_TAIL_LONG && !ends_tail_constructed(this_shape))
            fault = FAULT_LONE_TAG;
        end
        bits = 3'(rng.next32());
        stnum[this_shape]++;
        frame = ends_frame(
            this_shape,
            stnum[this_shape],
            bits,
            fault,
            rng.range(
                0, 3
            ),
            rng.range(
                0, 4
            ),
            rng.range(
                0, 4
            ),
            rng.range(
                0, 4
            ),
            rng.range(
                0, 5
            ),
            rng.chance(
                25
            ),
            sub
        );

        // the outcome and dataset by construction, against the reference model
        result = model.supervision.walk(frame, model.supervision.subs[sub]);
        what[port] = $sformatf(
            "shape %0d round %0d, %s, %0d bytes",
            this_shape,
            round,
            ends_fault_name(
                fault
            ),
            frame.size()
        );
        check(result.outcome == ends_outcome(fault), $sformatf(
              "%s: reference model outcome %0d, specification %0d",
              what[port],
              result.outcome,
              ends_outcome(
                  fault
              )
              ));
        if (fault == FAULT_NONE) begin
          check(result.dataset == (32'(bits) & ((32'h1 << ends_members(this_shape)) - 1)),
                $sformatf(
                "%s: reference model dataset %08x, built %0b", what[port], result.dataset, bits));
          lanes[(frame.size()-4)%4]++;
        end
        counted[ends_outcome(fault)]++;
        items[port]            = make_item(frame, what[port]);
        items[port].not_before = $realtime + 20.0;
        rx_driver[port].push(items[port]);
      end
      for (int port = 0; port < 2 && shape + port < ENDS_SHAPES; port++) begin
        wait_item_done(items[port]);
      end
      wait_ns(400.0);
      for (int port = 0; port < 2 && shape + port < ENDS_SHAPES; port++) begin
        ends_check_sub(ENDS_SUB + shape + port, what[port]);
      end
    end
    check_sub_counters();
    check_sub_events();
  end

  $display("frames good %0d, malformed %0d, cut off %0d; good PDU ends in lanes %0d %0d %0d %0d",
           counted[WALK_GOOD], counted[WALK_MALFORMED], counted[WALK_CUT_OFF], lanes[0], lanes[1],
           lanes[2], lanes[3]);
  check(lanes[0] > 0 && lanes[1] > 0 && lanes[2] > 0 && lanes[3] > 0,
        "stimulus: a byte lane of the last word never held a PDU end");
  check_all_subs(1);
  check_sub_events();
  check_sub_counters();
endtask

// ===========================================================================
// Counters cleared while they count
// ===========================================================================

localparam int COUNTER_SUB = 110;
localparam int COUNTER_MEETS = 4;

string gsub_counter_names[6] = '{
    "SUB.CNT_MALFORMED",
    "SUB.CNT_CUTOFF",
    "SUB.CNT_OUT_OF_SEQ",
    "SUB.CNT_EXPIRED",
    "SUB.CNT_OVERRUN",
    "SUB.CNT_START_LOST"
};

function automatic string gsub_model_name(int counter);
  return gsub_counter_names[counter].substr(4, gsub_counter_names[counter].len() - 1);
endfunction

// A clear of one counter driven on a core edge; returns the cycles from that
// edge to the edge that ends the cycle in which the clear acts.
task automatic counter_clear_timed(int counter, output int cycles);
  realtime       driven;
  logic    [1:0] response;
  @(posedge core_clk);
  driven = $realtime;
  axil.write(reg_address(gsub_counter_names[counter]), 32'h0000_0001, response, 4'hF, 1);
  check(response == AXI_RESP_OKAY, $sformatf(
        "clear of %s answered %0d", gsub_counter_names[counter], response));
  check(probe_clear_at[PROBE_GSUB][counter] > driven, $sformatf(
        "stimulus: no clear of %s seen", gsub_counter_names[counter]));
  cycles = core_cycles(driven, probe_clear_at[PROBE_GSUB][counter]);
  model.supervision.count[gsub_model_name(counter)] = 0;
endtask

// Drives a clear so that it acts at 'at' plus 'lead' cycles; returns whether
// it met an event of the counter in that cycle.
task automatic counter_clear_at(int counter, realtime at, int lead, int clear_cycles,
                                output bit met);
  int unsigned       meets;
  logic        [1:0] response;
  int                delay;
  meets = probe_meets[PROBE_GSUB][counter];
  @(posedge core_clk);
  delay = lead - clear_cycles - core_cycles(at, $realtime);
  met   = 0;
  if (delay < 0) begin
    fail($sformatf(
         "stimulus: %s, the clear would act %0d cycles late", gsub_counter_names[counter], -delay));
    return;
  end
  repeat (delay) @(posedge core_clk);
  axil.write(reg_address(gsub_counter_names[counter]), 32'h0000_0001, response, 4'hF, 1);
  check(response == AXI_RESP_OKAY, $sformatf(
        "clear of %s answered %0d", gsub_counter_names[counter], response));
  met = probe_meets[PROBE_GSUB][counter] == meets + 1;
endtask

// one frame of subscription COUNTER_SUB with the given fault, on port A
int counter_stnum = 500;

task automatic counter_frame(ends_fault_e fault, output gmii_rx_item item);
  bytes_t frame;
  counter_stnum++;
  frame = ends_frame(1, counter_stnum, 3'(rng.next32()), fault, rng.range(0, 3), 0, 0, 0, 0, 0,
                     COUNTER_SUB);
  item = make_item(frame, ends_fault_name(fault));
  rx_driver[0].push(item);
endtask

// Clears of a frame counter in the cycle of its event. The port's DD request
// leads the count by a fixed number of cycles, learnt from one frame; the
// clear is aimed at the count, and where it misses, the aim moves by one
// cycle and the counter is cleared afresh.
task automatic counter_meet_frames(int counter, ends_fault_e fault);
  gmii_rx_item item;
  realtime     since;
  realtime     sign;
  int          lead;
  int          clear_cycles;
  int          met_count;
  int          tries;
  int          offsets      [3] = '{0, -1, 1};
  bit          met;
  string       name;
  name  = gsub_counter_names[counter];

  since = $realtime;
  counter_frame(fault, item);
  wait_item_done(item);
  wait_ns(1000.0);
  check(probe_event_at[PROBE_GSUB][counter] > since && probe_event_at[PROBE_DD_REQ][0] > since,
        $sformatf("stimulus: no count of %s or no DD request seen", name));
  lead = core_cycles(probe_event_at[PROBE_DD_REQ][0], probe_event_at[PROBE_GSUB][counter]);
  reg_expect(name, 32'(model.supervision.counted(gsub_model_name(counter))));
  counter_clear_timed(counter, clear_cycles);
  reg_expect(name, 0);
  $display("%s: count %0d cycles after the DD request, clear acting %0d cycles after its write",
           name, lead, clear_cycles);

  met_count = 0;
  tries     = 0;
  while (met_count < COUNTER_MEETS && tries < 4 * COUNTER_MEETS) begin
    since = $realtime;
    counter_frame(fault, item);
    while (probe_event_at[PROBE_DD_REQ][0] <= since) @(posedge core_clk);
    sign = probe_event_at[PROBE_DD_REQ][0];
    counter_clear_at(counter, sign, lead + offsets[tries%3], clear_cycles, met);
    tries++;
    wait_item_done(item);
    wait_ns(1000.0);
    if (met) begin
      met_count++;
      model.supervision.count[gsub_model_name(counter)] = 1;
      reg_expect(name, 1);
    end else begin
      counter_clear_timed(counter, clear_cycles);
      reg_expect(name, 0);
    end
  end
  $display("%s: %0d clears met their count in %0d tries", name, met_count, tries);
  check(met_count == COUNTER_MEETS, $sformatf(
        "stimulus: %0d of %0d clears of %s met a count", met_count, COUNTER_MEETS, name));
endtask

// Clears of CNT_EXPIRED in the cycle of an expiry. Subscriptions first to
// first + count - 1 expire 3 us apart; the tick of each deadline leads the
// count by a fixed number of cycles, learnt from the first.
task automatic counter_meet_expiries(int first, int count);
  realtime tick;
  int      lead;
  int      clear_cycles;
  int      met_count;
  int      tries;
  int      offsets      [3] = '{0, -1, 1};
  bit      met;
  realtime start;

  start = $realtime + 2000.0;
  for (int sub = first; sub < first + count; sub++) begin
    gmii_rx_item item;
    item            = make_item(group_frame(sub, 1, 11'(rng.next32())), "expiry");
    item.not_before = start + real'(sub - first) * 3000.0;
    rx_driver[sub%2].push(item);
  end
  wait_rx_idle();
  wait_ns(1000.0);
  for (int sub = first + 1; sub < first + count; sub++) begin
    check(
        model.supervision.subs[sub].deadline_us >= model.supervision.subs[sub-1].deadline_us + 2
          && model.supervision.subs[sub].deadline_late_us == model.supervision.subs[sub].deadline_us,
        $sformatf("stimulus: deadline of subscription %0d too close to the one before", sub));
  end

  // the first expiry gives the lead
  tick = model.supervision.expiry_time(first);
  wait_ns(tick - $realtime + 1000.0);
  model.supervision.expire_until($realtime);
  check(probe_event_at[PROBE_GSUB][3] > tick, "stimulus: first expiry not counted");
  lead = core_cycles(tick, probe_event_at[PROBE_GSUB][3]);
  reg_expect("SUB.CNT_EXPIRED", 32'(model.supervision.counted("CNT_EXPIRED")));
  counter_clear_timed(3, clear_cycles);
  $display(
      "SUB.CNT_EXPIRED: count %0d cycles after the tick, clear acting %0d cycles after its write",
      lead, clear_cycles);
  check(lead > clear_cycles + 2, "stimulus: the expiry follows its tick too closely for a clear");

  met_count = 0;
  tries     = 0;
  for (int sub = first + 1; sub < first + count && met_count < COUNTER_MEETS; sub++) begin
    tick = model.supervision.expiry_time(sub);
    if (tick - 2.0 * core_period_ns > $realtime) wait_ns(tick - $realtime - 2.0 * core_period_ns);
    counter_clear_at(3, tick, lead + offsets[tries%3], clear_cycles, met);
    tries++;
    wait_ns(300.0);
    model.supervision.expire_until($realtime);
    if (met) begin
      met_count++;
      model.supervision.count["CNT_EXPIRED"] = 1;
      reg_expect("SUB.CNT_EXPIRED", 1);
    end else begin
      counter_clear_timed(3, clear_cycles);
      reg_expect("SUB.CNT_EXPIRED", 0);
    end
  end
  $display("SUB.CNT_EXPIRED: %0d clears met an expiry in %0d tries", met_count, tries);
  check(met_count == COUNTER_MEETS, $sformatf(
        "stimulus: %0d of %0d clears of SUB.CNT_EXPIRED met an expiry", met_count, COUNTER_MEETS));
  wait_ns(model.supervision.expiry_time(first + count - 1) - $realtime + 1000.0);
  model.supervision.expire_until($realtime);
endtask

// A slot of 64 expiries counts one a cycle; a clear in the middle of the
// burst keeps the counts from its cycle on.
task automatic counter_burst(bit clear);
  realtime        written;
  realtime        answered;
  logic    [ 1:0] response;
  logic    [31:0] value;
  int             lower;
  int             upper;
  counter_clear_timed(3, lower);
  group_build(0, 64, 0, "build of 64");
  group_visit_start(0, 20, 40);
  if (clear) begin
    while (changes_of_cause(visit_from, 1, 0, 64) < 16) @(posedge core_clk);
    repeat (rng.range(0, 12)) @(posedge core_clk);
    written = $realtime;
    axil.write(reg_address("SUB.CNT_EXPIRED"), 32'hFFFF_FFFF, response, 4'hF, 1);
    answered = $realtime;
    check(response == AXI_RESP_OKAY, "clear of SUB.CNT_EXPIRED refused");
  end
  group_visit_end(0, 64, clear ? "visit of 64 with a clear" : "visit of 64");
  reg_read("SUB.CNT_EXPIRED", value);
  if (!clear) begin
    check(value == 64, $sformatf("CNT_EXPIRED %0d after a slot of 64 expiries", value));
    model.supervision.count["CNT_EXPIRED"] = 64;
    return;
  end

  // the expiries seen at the outputs after the write's answer were counted,
  // and none seen before its address was driven
  lower = 0;
  upper = 0;
  for (int index = visit_from; index < out_changes.size(); index++) begin
    realtime at;
    if (out_changes[index].cause != 1 || out_changes[index].sub >= 64) continue;
    at = $realtime - real'(out_cycle - longint'(out_changes[index].cycle)) * core_period_ns;
    if (at > answered + 8.0 * core_period_ns) lower++;
    if (at >= written - 8.0 * core_period_ns) upper++;
  end
  $display("CNT_EXPIRED %0d after a clear in the burst, bounds %0d to %0d", value, lower, upper);
  check(value >= lower && value <= upper, $sformatf(
        "CNT_EXPIRED %0d after a clear in the burst, outside %0d to %0d", value, lower, upper));
  check(lower >= 8 && upper <= 60, "stimulus: the clear did not fall inside the burst");
  model.supervision.count["CNT_EXPIRED"] = value;
endtask

task automatic test_sub_counter_clear();
  logic [15:0] position[32];
  model.supervision.depth = 1 << 30;
  cls_write_entry(CLS_TABLE_CLASS, 0, {GOOSE_GROUP, 64'h0}, {48'hFFFF_FFFF_FFFF, 64'h0}, 1, 0);
  base_positions(group_positions);
  ends_positions(1, position);
  sub_setup(COUNTER_SUB, {GOOSE_GROUP, 16'h0, 16'h0, sub_appid(COUNTER_SUB), 16'h0}, {
            48'hFFFF_FFFF_FFFF, 16'h0, 16'h0, 16'hFFFF, 16'h0}, ends_members(1), position);
  for (int sub = 0; sub < 88; sub++) sub_config_base(sub);
  sub_config_base(WALKER_SUB_A);
  sub_config_base(WALKER_SUB_B);
  sub_config_base(CONFIG_SUB);
  foreach (group_stnum[index]) group_stnum[index] = 0;
  out_watch = 1;
  repeat (2) @(posedge core_clk);
  group_calibrate();

  counter_meet_frames(0, FAULT_DATA_LONG);
  counter_meet_frames(1, FAULT_PDU_LONG);
  counter_meet_expiries(64, 24);
  counter_burst(0);
  counter_burst(1);
  counter_burst(1);

  // every counter against the model, the clears of the others included
  for (int counter = 0; counter < 6; counter++) begin
    reg_expect(gsub_counter_names[counter], 32'(model.supervision.counted(gsub_model_name(counter)
               )));
  end
  check_all_subs(1);
  out_watch = 0;
endtask
