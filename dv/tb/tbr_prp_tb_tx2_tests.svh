// =============================================================================
// tbr_prp_tb_tx2_tests.svh : transmit tests under load, outage and full size
// =============================================================================

// ===========================================================================
// Constants
// ===========================================================================

localparam logic [19:0] PUB_BLOCK_BASE = 20'h5_1000;
localparam int PUB_BLOCK_STEP = 'h80;
localparam int LEAD_NS = 58;
localparam real PREAMBLE_NS = 56.0;
localparam real GAP_NS = 96.0;

// ===========================================================================
// Time conversions
// ===========================================================================

// simulation time at which monotonic time reaches a value
function automatic realtime mono_sim(longint unsigned mono_ns);
  return model.clock.epoch + real'(mono_ns) / model.clock.ns_per_cycle * CORE_PERIOD_NS;
endfunction

// ===========================================================================
// Publication state through the snapshot block
// ===========================================================================

longint event_of[string];

function automatic string state_key(int pub, int unsigned stnum);
  return $sformatf("%0d/%0d", pub, stnum);
endfunction

// reads stNum and E of a publication and keeps E for its state
task automatic pub_event_time(int pub, output longint unsigned event_ns, output int unsigned stnum);
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  axil_read(PUB_BLOCK_BASE + PUB_BLOCK_STEP * pub, value);
  stnum = value;
  axil_read(PUB_BLOCK_BASE + PUB_BLOCK_STEP * pub + 'h28, low);
  axil_read(PUB_BLOCK_BASE + PUB_BLOCK_STEP * pub + 'h2C, high);
  event_ns = {high[15:0], low};
  event_of[state_key(pub, stnum)] = event_ns;
endtask

// due time of copy j of a logged frame, from the event time of its state
function automatic longint unsigned due_of(tx_pub_sent entry);
  string key;
  key = state_key(entry.pub, entry.stnum);
  if (!event_of.exists(key)) return 0;
  return event_of[key] + LEAD_NS + tx_check.pubs[entry.pub].offset_of(entry.copy);
endfunction

// A trip edge at the pin; the state's event time is read back afterwards.
task automatic trip_event(int trip_input, int pub, real width_ns = 50.0);
  longint unsigned event_ns;
  int unsigned     stnum;
  trip_pulse(trip_input, width_ns);
  pub_event_time(pub, event_ns, stnum);
  check(stnum == tx_check.pubs[pub].stnum, $sformatf(
        "publication %0d stNum %0d after a trip, model %0d", pub, stnum, tx_check.pubs[pub].stnum));
endtask

// An event raised from software. The model takes the new state before the
// write, and narrows the window for frames of the old state to the cancel
// once the event time has been read back.
task automatic soft_event(int pub);
  pub_model        state;
  longint unsigned event_ns;
  int unsigned     stnum;
  state = tx_check.pubs[pub];
  tx_check.new_state(pub, $realtime, 1.0e6);
  state.t_known = 0;
  state.timed   = 0;
  reg_write("PUB.EVENT", pub);
  pub_event_time(pub, event_ns, stnum);
  check(stnum == state.stnum, $sformatf(
        "publication %0d stNum %0d after EVENT, model %0d", pub, stnum, state.stnum));
  state.prev_until = mono_sim(event_ns) + 2.0 * CORE_PERIOD_NS + 1.0;
  state.mono_event = real'(event_ns) - 0.5;
  state.t_event    = mono_sim(event_ns);
  state.t_known    = 1;
  foreach (tx_check.pub_log[index]) begin
    tx_pub_sent entry;
    entry = tx_check.pub_log[index];
    if (entry.pub == pub && entry.old_state && entry.stnum == state.prev_stnum) begin
      check(entry.t_en < state.prev_until, $sformatf(
            "publication %0d: stNum %0d sent after the cancel of its state", pub, entry.stnum));
    end
  end
endtask

// ===========================================================================
// Templates made from one case
// ===========================================================================

// tpl_small with its own destination, source and APPID, so that every
// publication can be told apart on the wire
function automatic bytes_t numbered_template(int pub);
  bytes_t data;
  data     = cases_tx.get("tpl_small");
  data[5]  = 8'(pub);
  data[11] = 8'(pub);
  data[15] = 8'(pub);
  return data;
endfunction

task automatic pub_load(int pub, bytes_t data, string offsets_from, logic [1:0] lans,
                        longint unsigned t_min, longint unsigned t_max, int tal_mult,
                        int trip_input, bit bound);
  logic     [31:0] status;
  pub_model        state;
  do reg_read("TX.TPL_STATUS", status); while (status[0]);
  for (int word = 0; word < (data.size() + 3) / 4; word++) begin
    logic [31:0] value;
    value = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (4 * word + lane < data.size()) value[8*lane+:8] = data[4*word+lane];
    end
    axil_write(reg_address("TX.TPL_STAGE") + 4 * word, value);
  end
  reg_write("TX.TPL_COMMIT", pub);
  do reg_read("TX.TPL_STATUS", status); while (status[0]);

  state                = tx_check.pubs[pub];
  state.template_bytes = data;
  state.length         = data.size();
  state.off_stnum      = cases_tx.get_meta(offsets_from, "off_stnum");
  state.off_sqnum      = cases_tx.get_meta(offsets_from, "off_sqnum");
  state.off_tal        = cases_tx.get_meta(offsets_from, "off_tal");
  state.off_t          = cases_tx.get_meta(offsets_from, "off_t");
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
// Host load
// ===========================================================================

// LANs on which queued host frames are expected; a test clears a bit while
// that LAN is down
logic [1:0] host_expect_lans = 2'b11;
bit host_load_on;
int host_load_frames;
int host_load_ordinal;

task automatic host_send_expect(bytes_t data, logic [1:0] lans, logic [1:0] expect_lans,
                                bit stamp = 0, logic [7:0] tag = 0);
  host_tx_expect        item;
  logic          [11:0] user;
  user      = {tag, stamp, 1'b0, lans};
  item      = new();
  item.id   = host_tx_ordinal++;
  item.data = data;
  item.user = user;
  item.seq  = -1;
  if (expect_lans[0]) tx_check.host_queue_a.push_back(item);
  if (expect_lans[1]) tx_check.host_queue_b.push_back(item);
  void'(host_source.queue_frame(data, user));
endtask

// keeps the host stream busy with frames of 60 to 1,518 bytes for both LANs
task automatic host_load(int size_low = 60, int size_high = 1518);
  host_source.gap_percent = 0;
  host_load_on            = 1;
  fork
    begin
      while (host_load_on) begin
        if (host_source.pending.size() < 3) begin
          int size;
          size = rng.range(size_low, size_high);
          host_send_expect(ethernet(
                           HOST_MAC,
                           node_mac(
                               600 + host_load_ordinal % 64
                           ),
                           16'h88B5,
                           size - 14,
                           8'(host_load_ordinal)
                           ), 2'b11, host_expect_lans);
          host_load_ordinal++;
          host_load_frames++;
        end
        @(posedge core_clk);
      end
    end
  join_none
endtask

task automatic host_load_stop();
  host_load_on = 0;
  @(posedge core_clk);
endtask

// the burst on a LAN that holds the wire at a moment, with its gap after it
function automatic gmii_tx_frame burst_at(int port, realtime when, realtime except_sfd);
  gmii_tx_frame found;
  found = null;
  foreach (tx_monitor[port].frames[index]) begin
    gmii_tx_frame frame;
    frame = tx_monitor[port].frames[index];
    if (frame.t_sfd == except_sfd) continue;
    if (frame.t_en <= when && frame.t_end + GAP_NS > when) found = frame;
  end
  return found;
endfunction

// ===========================================================================
// Express copies under saturating host traffic
// ===========================================================================

task automatic test_tx_express_load();
  real         lead_min;
  real         lead_max;
  real         lead_mean;
  real         worst_added;
  real         worst_error;
  real         least_margin;
  realtime     base;
  realtime     window_start   [63];
  longint      offset         [ 3];
  int          checked;
  int          behind_express;
  int          seen           [ 3] [2];
  int unsigned load_state     [ 3];

  tx_check.log_pub        = 1;
  tx_check.unique_seq     = 1;
  tx_check.max_copy_index = 0;
  tx_check.trip_limit_ns  = 1.0e9;
  lans_up();
  pub_setup(0, "tpl_small", 2'b11, 64'd4_000, 64'd256_000, 2, 0);
  pub_setup(1, "tpl_medium", 2'b11, 64'd4_000, 64'd256_000, 2, 1);
  pub_setup(2, "tpl_tagged", 2'b11, 64'd4_000, 64'd256_000, 3, 2, 0);

  // the same copies at idle: lead from due time to SFD
  for (int pub = 0; pub < 3; pub++) begin
    if (pub < 2) trip_event(pub, pub);
    else soft_event(pub);
    wait_ns(30_000.0);
    reg_write("PUB.DISABLE", pub);
    wait_ns(2_000.0);
    reg_write("PUB.ENABLE", pub);
  end
  lead_min = 1.0e9;
  lead_max = -1.0e9;
  checked  = 0;
  foreach (tx_check.pub_log[index]) begin
    tx_pub_sent entry;
    real        lead;
    entry = tx_check.pub_log[index];
    lead  = entry.t_sfd - mono_sim(due_of(entry));
    if (lead < lead_min) lead_min = lead;
    if (lead > lead_max) lead_max = lead;
    checked++;
  end
  check(checked == 3 * 4 * 2, $sformatf("%0d idle copies seen, 24 expected", checked));
  lead_mean = (lead_min + lead_max) / 2.0;
  $display("MEASURE express_idle_lead_ns %0.1f to %0.1f ns", lead_min, lead_max);
  tx_check.pub_log.delete();

  // event instants whose copies never come within 16 us of another's
  offset[0] = 0;
  for (int attempt = 0; attempt < 100_000; attempt++) begin
    bit clash;
    offset[1] = longint'(rng.range(20, 250)) * 1000;
    offset[2] = longint'(rng.range(20, 250)) * 1000;
    clash     = 0;
    for (int pub = 1; pub < 3 && !clash; pub++) begin
      for (int other = 0; other < pub && !clash; other++) begin
        for (int copy = 0; copy < 24; copy++) begin
          for (int mine = 0; mine < 24; mine++) begin
            longint distance;
            distance = offset[pub] + longint'(tx_check.pubs[pub].offset_of(mine)) - offset[other] -
                longint'(tx_check.pubs[other].offset_of(copy));
            if (distance < 16_000 && distance > -16_000) clash = 1;
          end
        end
      end
    end
    if (!clash) break;
    check(attempt < 99_999, "no event instants without clashing copies found");
  end

  // Both LANs are saturated from 20 us before each copy is due to 10 us
  // after it; the host stream rests in between to keep the run short.
  base = $realtime + 30_000.0;
  foreach (window_start[index]) window_start[index] = 0.0;
  for (int pub = 0; pub < 3; pub++) begin
    for (int copy = 0; copy <= 20; copy++) begin
      window_start[pub*21+copy] =
          base + real'(offset[pub]) + real'(tx_check.pubs[pub].offset_of(copy)) - 20_000.0;
    end
  end
  window_start.sort();
  fork
    begin
      realtime window_end;
      window_end = 0.0;
      foreach (window_start[index]) begin
        if (window_start[index] > window_end) begin
          if (host_load_on) host_load_stop();
          wait_ns(window_start[index] - $realtime);
          host_load();
        end
        window_end = window_start[index] + 30_000.0;
        if (index == $size(window_start) - 1 || window_start[index+1] > window_end) begin
          wait_ns(window_end - $realtime);
        end
      end
      host_load_stop();
    end
    begin
      for (int step = 0; step < 3; step++) begin
        int pub;
        pub = 0;
        for (int candidate = 0; candidate < 3; candidate++) begin
          int rank;
          rank = 0;
          for (int other = 0; other < 3; other++) if (offset[other] < offset[candidate]) rank++;
          if (rank == step) pub = candidate;
        end
        wait_ns(base + real'(offset[pub]) + rng.uniform() * 8.0 - $realtime);
        if (pub < 2) trip_event(pub, pub);
        else soft_event(pub);
        load_state[pub] = tx_check.pubs[pub].stnum;
      end
    end
  join
  wait_tx_idle();

  // each copy against the same copy at idle
  worst_added    = 0.0;
  worst_error    = 0.0;
  least_margin   = 1.0e9;
  checked        = 0;
  behind_express = 0;
  seen           = '{default: 0};
  foreach (tx_check.pub_log[index]) begin
    tx_pub_sent   entry;
    gmii_tx_frame flight;
    realtime      due_sim;
    realtime      idle_en;
    real          remaining;
    real          added;
    real          bound;
    real          ahead;
    int           ahead_count;
    entry = tx_check.pub_log[index];
    if (entry.old_state || entry.stnum != load_state[entry.pub] || entry.copy > 20) continue;
    due_sim   = mono_sim(due_of(entry));
    idle_en   = due_sim + lead_min - PREAMBLE_NS;
    flight    = burst_at(entry.port, idle_en, entry.t_sfd);
    remaining = (flight == null) ? 0.0 : flight.t_end - idle_en;
    if (remaining < 0.0) remaining = 0.0;

    // Express frames queued ahead of the copy go first, each with its gap. A
    // normal frame that starts after the copy would have started at idle was
    // chosen although the copy waited.
    ahead       = 0.0;
    ahead_count = 0;
    foreach (tx_monitor[entry.port].frames[position]) begin
      gmii_tx_frame frame;
      frame = tx_monitor[entry.port].frames[position];
      if (frame.fragment || frame.t_sfd == entry.t_sfd) continue;
      if (frame.t_en > idle_en + 2.0 && frame.t_en < entry.t_en) begin
        if (tx_check.find_pub(frame.data) >= 0) begin
          ahead += frame.t_end - frame.t_en + GAP_NS;
          ahead_count++;
        end else begin
          fail($sformatf(
               "LAN %0d publication %0d copy %0d: a normal frame started at %0.1f ns, after the copy was due to start at %0.1f ns",
               entry.port,
               entry.pub,
               entry.copy,
               frame.t_en,
               idle_en
               ));
        end
      end
    end
    if (ahead_count > 0) behind_express++;
    added = entry.t_sfd - (due_sim + lead_mean);
    bound = remaining + GAP_NS + ahead + (lead_max - lead_mean) + 1.0;
    checked++;
    seen[entry.pub][entry.port]++;
    if (added > worst_added) worst_added = added;
    if (ahead_count == 0 && bound - added < least_margin) least_margin = bound - added;
    if (entry.copy >= 1 && (added < 0 ? -added : added) > worst_error) begin
      worst_error = added < 0 ? -added : added;
    end
    $display(
        "express copy: LAN %0d publication %0d copy %2d added %8.1f ns, bound %8.1f ns, %0d ahead",
        entry.port, entry.pub, entry.copy, added, bound, ahead_count);
    check(added <= bound && added >= -(lead_mean - lead_min) - 1.0, $sformatf(
          "LAN %0d publication %0d copy %0d: added delay %0.1f ns, bound %0.1f ns (%0.1f ns left of the frame in flight, %0d express frames ahead)",
          entry.port,
          entry.pub,
          entry.copy,
          added,
          bound,
          remaining,
          ahead_count
          ));
  end
  for (int pub = 0; pub < 3; pub++) begin
    for (int port = 0; port < 2; port++) begin
      check(seen[pub][port] == 21, $sformatf(
            "publication %0d LAN %0d: %0d of copies 0 to 20 seen under load",
            pub,
            port,
            seen[pub][port]
            ));
    end
  end
  $display("MEASURE express_added_delay_ns %0.1f ns over %0d copies (bound: frame in flight + gap)",
           worst_added, checked);
  $display("MEASURE express_bound_margin_ns %0.1f ns (copies with no express frame ahead)",
           least_margin);
  $display("MEASURE express_behind_express %0d copies waited for an earlier copy as well",
           behind_express);
  $display("MEASURE copy_error_under_load_ns %0.1f ns (copies 1 to 20)", worst_error);
  $display("MEASURE host_frames_under_load %0d", host_load_frames);
  reg_expect("TX.HOST_FRAMES", host_load_frames);
  reg_expect("TX.HOST_ERRORS", 0);
  reg_expect("TX.UNDERRUNS_A", 0);
  reg_expect("TX.UNDERRUNS_B", 0);
endtask

// ===========================================================================
// All 64 publications at once
// ===========================================================================

task automatic test_tx_full_size();
  longint unsigned t_min_of    [ 4] = '{4_000, 6_000, 10_000, 25_000};
  longint unsigned t_max_of    [ 4] = '{100_000, 160_000, 256_000, 400_000};
  realtime         t_stop;
  int              ties;
  int              same_cycle;
  int              ordered;
  real             worst_delay;
  tx_pub_sent      last        [ 2];
  int              count       [64]                                         [2];
  int              last_copy   [64]                                         [2];

  tx_check.log_pub        = 1;
  tx_check.unique_seq     = 1;
  tx_check.max_copy_index = 0;
  tx_check.trip_limit_ns  = 1.0e9;
  lans_up();

  // eight groups of eight; seven of each group follow its trip input, the
  // eighth is raised from software. Within a group t_min falls by the event
  // spacing of one core cycle, so copies 1 of a group fall due together.
  for (int pub = 0; pub < 64; pub++) begin
    int                    group;
    int                    member;
    longint unsigned       t_min;
    logic            [1:0] lans;
    group  = pub / 8;
    member = pub % 8;
    t_min  = t_min_of[group%4] - longint'($floor(real'(member) * CORE_PERIOD_NS));
    lans   = (pub % 11 == 5) ? 2'b01 : ((pub % 13 == 6) ? 2'b10 : 2'b11);
    pub_load(pub, numbered_template(pub), "tpl_small", lans, t_min, t_max_of[(group+member)%4],
             1 + member % 3, group, member != 7);
  end
  reg_expect("PUB.ENABLED_LO", 32'hFFFF_FFFF);

  // trips of every group, and the software events, at random instants
  fork
    begin
      for (int group = 0; group < 8; group++) begin
        wait_ns(real'(rng.range(300, 6_000)) + rng.uniform() * 8.0);
        trip_pulse(group, 40.0);
      end
    end
    begin
      for (int group = 0; group < 8; group++) begin
        wait_ns(real'(rng.range(2_000, 9_000)));
        soft_event(8 * group + 7);
      end
    end
  join
  wait_ns(1_000.0);
  for (int pub = 0; pub < 64; pub++) begin
    longint unsigned event_ns;
    int unsigned     stnum;
    if (pub % 8 != 7) begin
      pub_event_time(pub, event_ns, stnum);
      check(stnum == 1, $sformatf("publication %0d stNum %0d after its trip", pub, stnum));
    end
  end
  reg_expect("PUB.ACTIVE_LO", 32'hFFFF_FFFF);
  reg_expect("PUB.ACTIVE_HI", 32'hFFFF_FFFF);
  wait_ns(1_200_000.0);
  t_stop = $realtime;
  for (int pub = 0; pub < 64; pub++) reg_write("PUB.DISABLE", pub);
  wait_ns(30_000.0);

  // per LAN, the copies leave earliest due first, ties to the lower index
  ties        = 0;
  same_cycle  = 0;
  ordered     = 0;
  worst_delay = 0.0;
  count       = '{default: 0};
  last_copy   = '{default: -1};
  last        = '{null, null};
  foreach (tx_check.pub_log[index]) begin
    tx_pub_sent      entry;
    longint unsigned due;
    real             delay;
    entry = tx_check.pub_log[index];
    due   = due_of(entry);
    check(due != 0, $sformatf("publication %0d: no event time for stNum %0d", entry.pub, entry.stnum
          ));
    delay = entry.t_sfd - mono_sim(due);
    if (delay > worst_delay) worst_delay = delay;
    check(delay >= 72.0, $sformatf(
          "LAN %0d publication %0d copy %0d: SFD %0.1f ns after its due time, early",
          entry.port,
          entry.pub,
          entry.copy,
          delay
          ));
    count[entry.pub][entry.port]++;
    check(entry.copy == last_copy[entry.pub][entry.port] + 1, $sformatf(
          "LAN %0d publication %0d: copy %0d after copy %0d",
          entry.port,
          entry.pub,
          entry.copy,
          last_copy[entry.pub][entry.port]
          ));
    last_copy[entry.pub][entry.port] = entry.copy;
    if (last[entry.port] != null) begin
      tx_pub_sent      previous;
      longint unsigned due_before;
      previous   = last[entry.port];
      due_before = due_of(previous);
      if (due_before == due) ties++;
      if ($ceil(
              real'(due_before) / model.clock.ns_per_cycle
          ) == $ceil(
              real'(due) / model.clock.ns_per_cycle
          )) begin
        same_cycle++;
      end
      check(due_before < due || (due_before == due && previous.pub < entry.pub), $sformatf(
            "LAN %0d: publication %0d copy %0d (due %0d) after publication %0d copy %0d (due %0d)",
            entry.port,
            entry.pub,
            entry.copy,
            due,
            previous.pub,
            previous.copy,
            due_before
            ));
      ordered++;
    end
    last[entry.port] = entry;
  end

  // every copy due well before the stop was sent on each LAN of its mask
  for (int pub = 0; pub < 64; pub++) begin
    pub_model state;
    int       due_count;
    state     = tx_check.pubs[pub];
    due_count = 0;
    while (mono_sim(
        event_of[state_key(pub, 1)] + LEAD_NS + state.offset_of(due_count)
    ) < t_stop - 100_000.0) begin
      due_count++;
    end
    for (int port = 0; port < 2; port++) begin
      if (state.lans[port]) begin
        check(count[pub][port] >= due_count, $sformatf(
              "publication %0d LAN %0d: %0d copies sent, %0d were due",
              pub,
              port,
              count[pub][port],
              due_count
              ));
      end else begin
        check(count[pub][port] == 0, $sformatf(
              "publication %0d sent on LAN %0d outside its mask", pub, port));
      end
    end
  end
  check(same_cycle > 0, "no two successive copies fell due in the same cycle");
  $display(
      "MEASURE full_size_copies %0d (%0d successive pairs due in one cycle, %0d equal due times)",
      tx_check.pub_log.size(), same_cycle, ties);
  $display("MEASURE full_size_worst_delay_ns %0.1f ns from due time to SFD", worst_delay);
  reg_expect("TX.UNDERRUNS_A", 0);
  reg_expect("TX.UNDERRUNS_B", 0);
endtask

// ===========================================================================
// Helpers of the outage tests
// ===========================================================================

// polls LAN_STATUS until the masked bits read as wanted
task automatic wait_lan_status(logic [31:0] mask, logic [31:0] want, real timeout_ns, string what);
  logic    [31:0] status;
  realtime        limit;
  limit = $realtime + timeout_ns;
  do begin
    reg_read("TX.LAN_STATUS", status);
    if ($realtime > limit) begin
      fail($sformatf("%s: LAN_STATUS %08x after %0.0f ns", what, status, timeout_ns));
      break;
    end
  end while ((status & mask) != want);
endtask

// waits until the host stream has taken every queued frame
task automatic host_stream_drain(real timeout_ns = 200_000.0);
  realtime limit;
  limit = $realtime + timeout_ns;
  while (host_source.pending.size() > 0 || (host_source.current != null
                                            && !host_source.current.done)) begin
    @(posedge core_clk);
    if ($realtime > limit) begin
      fail("host stream not drained");
      break;
    end
  end
endtask

task automatic wait_lan_idle(int port, real timeout_ns = 100_000.0);
  realtime limit;
  limit = $realtime + timeout_ns;
  while ((port == 0 ? tx_a_if.tx_en : tx_b_if.tx_en) !== 1'b0) begin
    @(posedge core_clk);
    if ($realtime > limit) begin
      fail($sformatf("LAN %0d never went idle", port));
      break;
    end
  end
endtask

// A LAN goes down: what it had queued is never sent, and until it is up
// again host frames are expected on the other LAN only.
function automatic void lan_lost(int port);
  if (port == 0) tx_check.host_queue_a.delete();
  else tx_check.host_queue_b.delete();
  host_expect_lans[port] = 1'b0;
  foreach (tx_check.pubs[pub]) tx_check.pubs[pub].resync[port] = 1;
endfunction

// the first moment from now on at which no copy of the given publications
// is due within 4 us, so that a trip finds the LANs idle
function automatic realtime quiet_moment(int first_pub, int last_pub);
  realtime candidate;
  bit      busy;
  candidate = $realtime;
  do begin
    busy = 0;
    for (int pub = first_pub; pub <= last_pub; pub++) begin
      string key;
      key = state_key(pub, tx_check.pubs[pub].stnum);
      if (!event_of.exists(key)) continue;
      for (int copy = 0; copy < 400; copy++) begin
        realtime due;
        due = mono_sim(event_of[key] + LEAD_NS + tx_check.pubs[pub].offset_of(copy));
        if (due > candidate + 4_000.0) break;
        if (due > candidate - 4_000.0) busy = 1;
      end
    end
    if (busy) candidate += 1_000.0;
  end while (busy);
  return candidate;
endfunction

// waits until every host frame expected on a LAN has left and the LAN is idle
task automatic wait_host_sent(int port);
  realtime limit;
  limit = $realtime + 200_000.0;
  while ((port == 0 ? tx_check.host_queue_a.size() : tx_check.host_queue_b.size()) > 0) begin
    @(posedge core_clk);
    if ($realtime > limit) begin
      fail($sformatf("host frames of LAN %0d never sent", port));
      break;
    end
  end
  wait_lan_idle(port);
endtask

// Waits until every LAN of the mask has been in one burst for a while, so
// that a cut falls into a host frame; no publication frame here is that long.
task automatic wait_long_burst(logic [1:0] lans, real min_ns = 2_200.0);
  bit      armed[2];
  realtime rise [2];
  bit      long [2];
  armed = '{0, 0};
  rise  = '{0.0, 0.0};
  forever begin
    @(posedge core_clk);
    for (int port = 0; port < 2; port++) begin
      logic enable;
      enable = port == 0 ? tx_a_if.tx_en : tx_b_if.tx_en;
      if (enable !== 1'b1) begin
        armed[port] = 1;
        rise[port]  = 0.0;
      end else if (armed[port] && rise[port] == 0.0) begin
        rise[port] = $realtime;
      end
      long[port] = !lans[port] || (rise[port] > 0.0 && $realtime - rise[port] > min_ns);
    end
    if (long[0] && long[1]) break;
  end
endtask

function automatic int frames_after(int port, realtime when);
  int total;
  total = 0;
  foreach (tx_monitor[port].frames[index]) begin
    if (tx_monitor[port].frames[index].t_en > when && !tx_monitor[port].frames[index].fragment) begin
      total++;
    end
  end
  return total;
endfunction

// ===========================================================================
// LAN A's transmit clock stops in mid-frame and comes back
// ===========================================================================

task automatic test_tx_outage();
  logic    [31:0] status;
  realtime        t_stop;
  realtime        t_back;
  realtime        t_trip;
  int             trips_before;

  tx_check.log_pub        = 1;
  tx_check.unique_seq     = 1;
  tx_check.max_copy_index = 0;
  lans_up();
  pub_setup(0, "tpl_small", 2'b11, 64'd20_000, 64'd100_000, 2, 0);
  pub_setup(1, "tpl_medium", 2'b11, 64'd10_000, 64'd50_000, 2, 1, 0);
  trip_event(0, 0);
  soft_event(1);

  // long host frames on both LANs; the clock stops in the middle of one
  host_load(1000, 1518);
  wait_ns(40_000.0);
  host_load_stop();
  wait_tx_start(0);
  while (!(tx_a_if.tx_en === 1'b1 && tx_monitor[0].frames.size() > 0
           && $realtime - tx_monitor[0].frames[$].t_end > 2_000.0)) begin
    @(posedge core_clk);
  end
  tx_check.allow_cut(0);
  gmii_hold[TX_A] = 1;
  t_stop          = $realtime;

  // an event before the stop is noticed still leaves on LAN B
  wait_ns(300.0);
  soft_event(1);

  // the LAN is taken down about 1 us after the stop
  wait_lan_status(32'h0000_0101, 32'h0, 3_000.0, "LAN A after its clock stopped");
  check($realtime - t_stop > 900.0, $sformatf(
        "LAN A taken down %0.0f ns after its clock stopped, 1 us expected", $realtime - t_stop));
  lan_lost(0);
  reg_expect("TX.IRQ_STATUS", 32'h10, 32'h30);
  host_stream_drain();

  // a trip reaches LAN B alone, with LAN B idle
  do begin
    wait_host_sent(1);
    wait_ns(quiet_moment(0, 1) - $realtime + rng.uniform() * 8.0);
  end while (tx_b_if.tx_en !== 1'b0 || $realtime - tx_monitor[1].frames[$].t_end < GAP_NS);
  trips_before = tx_check.first_copies;
  t_trip       = $realtime;
  trip_event(0, 0);
  wait_ns(2_000.0);
  check(tx_check.first_copies == trips_before + 1,
        "trip during the outage not seen on LAN B alone");
  foreach (tx_check.pub_log[index]) begin
    tx_pub_sent entry;
    entry = tx_check.pub_log[index];
    if (entry.pub == 0 && entry.copy == 0 && entry.stnum == tx_check.pubs[0].stnum) begin
      check(entry.port == 1, "a copy on LAN A while it was down");
      $display("MEASURE outage_trip_to_sfd_ns %0.1f ns on LAN B (target 400)",
               entry.t_sfd - t_trip);
    end
  end

  // host frames and copies keep leaving on LAN B
  host_load(60, 1518);
  wait_ns(60_000.0);
  host_load_stop();
  host_stream_drain();
  wait_lan_idle(1);

  // the clock returns: the cut burst ends, and LAN A comes back up
  gmii_hold[TX_A] = 0;
  t_back          = $realtime;
  wait_lan_status(32'h0000_0101, 32'h0000_0101, 5_000.0, "LAN A after its clock returned");
  check(tx_check.cuts[0] == 1, $sformatf("%0d cut bursts on LAN A, 1 expected", tx_check.cuts[0]));
  host_expect_lans = 2'b11;
  host_load(60, 1518);
  wait_ns(120_000.0);
  host_load_stop();
  wait_tx_idle();
  reg_write("PUB.DISABLE", 0);
  reg_write("PUB.DISABLE", 1);
  wait_ns(20_000.0);

  // LAN A sends whole frames again and is in step with LAN B
  check(frames_after(0, t_back) > 10, $sformatf(
        "%0d frames on LAN A after its clock returned", frames_after(0, t_back)));
  for (int pub = 0; pub < 2; pub++) begin
    check(tx_check.pubs[pub].next_sq[0] == tx_check.pubs[pub].next_sq[1], $sformatf(
          "publication %0d: next sqNum %0d on LAN A, %0d on LAN B",
          pub,
          tx_check.pubs[pub].next_sq[0],
          tx_check.pubs[pub].next_sq[1]
          ));
    check(!tx_check.pubs[pub].resync[0], $sformatf(
          "publication %0d sent no copy on LAN A after its return", pub));
  end
  reg_expect("TX.UNDERRUNS_B", 0);
  reg_expect("TX.HOST_FRAMES", host_load_frames);
  reg_expect("TX.HOST_DISCARDS", 0);
endtask

// ===========================================================================
// A trip while firmware rewrites the publication's template
// ===========================================================================

// latest offer of copy 0 after the trip edge at the pin
localparam real TRIP_TO_DISPATCH_NS = 72.0;

function automatic bytes_t template_variant(bytes_t data, int variant);
  bytes_t changed;
  changed                   = data;
  // control block name and the last dataset members
  changed[26]               = 8'h41 + 8'(variant % 26);
  changed[changed.size()-1] = 8'(variant & 1);
  changed[changed.size()-4] = 8'((variant >> 1) & 1);
  changed[changed.size()-7] = 8'((variant >> 2) & 1);
  return changed;
endfunction

task automatic test_tx_tpl_rewrite();
  pub_model        state;
  bytes_t          next;
  logic     [31:0] status;
  int              old_frames;
  int              new_frames;
  int              during_copy;
  event            commit_issued;

  tx_check.log_pub = 1;
  lans_up();
  pub_setup(0, "tpl_small", 2'b11, 64'd1_000_000, 64'd8_000_000, 2, 0);
  state       = tx_check.pubs[0];
  old_frames  = 0;
  new_frames  = 0;
  during_copy = 0;
  for (int round = 0; round < 16; round++) begin
    realtime t_commit;
    realtime t_done;
    realtime t_trip;
    int      first_entry;
    next               = template_variant(state.template_bytes, round + 1);
    state.alt_template = next;
    first_entry        = tx_check.pub_log.size();
    fork
      begin
        for (int word = 0; word < (next.size() + 3) / 4; word++) begin
          logic [31:0] value;
          value = '0;
          for (int lane = 0; lane < 4; lane++) begin
            if (4 * word + lane < next.size()) value[8*lane+:8] = next[4*word+lane];
          end
          axil_write(reg_address("TX.TPL_STAGE") + 4 * word, value);
        end
        t_commit = $realtime;
        ->commit_issued;
        reg_write("TX.TPL_COMMIT", 0);
        do reg_read("TX.TPL_STATUS", status); while (status[0]);
        t_done = $realtime;
      end
      begin
        // half of the trips land in the staging writes, half in the commit
        // write and the copy after it
        if (round % 2 == 0) wait_ns(real'(rng.range(0, 400)));
        else begin
          @(commit_issued);
          wait_ns(real'(rng.range(0, 400)) + rng.uniform() * 8.0);
        end
        t_trip = $realtime;
        trip_pulse(0, 40.0);
      end
    join
    wait_ns(3_000.0);
    check(tx_check.pub_log.size() == first_entry + 2, $sformatf(
          "round %0d: %0d frames for one trip, 2 expected",
          round,
          tx_check.pub_log.size() - first_entry
          ));
    for (int index = first_entry; index < tx_check.pub_log.size(); index++) begin
      tx_pub_sent entry;
      entry = tx_check.pub_log[index];
      if (entry.alt) new_frames++;
      else old_frames++;
      if (t_trip >= t_commit && t_trip <= t_done) during_copy++;
      // A commit that arrives before the dispatch is offered copies first, so
      // only a dispatch offered before the commit write must find the old template.
      if (t_trip + TRIP_TO_DISPATCH_NS < t_commit) begin
        check(!entry.alt, $sformatf(
              "round %0d: dispatch offered before the commit sent the new template", round));
      end
      if (t_trip > t_done) begin
        check(entry.alt, $sformatf(
              "round %0d: trip after the copy ended sent the old template", round));
      end
    end
    state.template_bytes = next;
    state.alt_template.delete();
  end
  $display("MEASURE tpl_rewrite_frames old %0d new %0d, %0d from trips in the commit", old_frames,
           new_frames, during_copy);
  $display("MEASURE tpl_rewrite_trip_to_sfd_ns %0.1f ns (target 400)", tx_check.worst_trip_ns);
  check(tx_check.first_copies == 32, $sformatf(
        "%0d first copies timed, 32 expected", tx_check.first_copies));
  check(old_frames > 0 && new_frames > 0, "the trips never saw both templates");
  check_tx_counters(0, 0);
endtask

// ===========================================================================
// LAN B disabled while copies of several states queue
// ===========================================================================

task automatic test_tx_lan_disable();
  logic    [31:0] value;
  realtime        t_down;
  realtime        t_up;
  int             later_b;

  tx_check.log_pub        = 1;
  tx_check.unique_seq     = 1;
  tx_check.max_copy_index = 0;
  tx_check.trip_limit_ns  = 1.0e9;
  lans_up();
  pub_setup(0, "tpl_small", 2'b11, 64'd2_000, 64'd40_000, 2, 0);
  pub_setup(1, "tpl_medium", 2'b11, 64'd3_000, 64'd30_000, 2, 1, 0);
  pub_setup(2, "tpl_tagged", 2'b11, 64'd2_000, 64'd20_000, 3, 2);

  // long host frames hold the wire, so copies wait in the express queues
  host_load(1200, 1518);
  wait_ns(30_000.0);
  for (int round = 0; round < 3; round++) begin
    trip_event(0, 0);
    wait_ns(real'(rng.range(300, 1_500)));
    soft_event(1);
    wait_ns(real'(rng.range(300, 1_500)));
    trip_event(2, 2);
    wait_ns(real'(rng.range(300, 1_500)));
  end

  // LAN B goes down in a host frame, with copies of superseded and current
  // states queued
  host_load_stop();
  wait_long_burst(2'b10);
  tx_check.allow_cut(1);
  t_down = $realtime;
  reg_write("TX.LAN_CTRL", 32'h0000_0301);
  wait_lan_status(32'h0000_0002, 32'h0, 1_000.0, "LAN B after its EN bit cleared");
  lan_lost(1);
  host_stream_drain();

  // new states while LAN B is down leave on LAN A only
  host_load(60, 1518);
  for (int round = 0; round < 3; round++) begin
    wait_ns(real'(rng.range(2_000, 6_000)));
    trip_event(0, 0);
    soft_event(1);
  end
  wait_ns(20_000.0);
  host_load_stop();
  host_stream_drain();

  // back up: only what is queued from now on leaves on LAN B
  t_up = $realtime;
  reg_write("TX.LAN_CTRL", 32'h0000_0303);
  wait_lan_status(32'h0000_0003, 32'h0000_0003, 2_000.0, "LAN B after its EN bit set");
  check(tx_check.cuts[1] <= 1, "more than one burst cut on LAN B");
  tx_check.cut_allowed[1] = 0;
  host_expect_lans = 2'b11;
  host_load(60, 1518);
  wait_ns(60_000.0);
  host_load_stop();
  wait_tx_idle();
  for (int pub = 0; pub < 3; pub++) reg_write("PUB.DISABLE", pub);
  wait_ns(20_000.0);

  later_b = 0;
  foreach (tx_check.pub_log[index]) begin
    tx_pub_sent entry;
    entry = tx_check.pub_log[index];
    if (entry.port != 1 || entry.t_en < t_down) continue;
    check(!entry.old_state, $sformatf(
          "LAN B: publication %0d sent stNum %0d of a superseded state after it was down",
          entry.pub,
          entry.stnum
          ));
    check(mono_sim(due_of(entry)) > t_up, $sformatf(
          "LAN B: publication %0d stNum %0d copy %0d, due before the LAN came back, sent after",
          entry.pub,
          entry.stnum,
          entry.copy
          ));
    later_b++;
  end
  check(later_b > 0, "no copy on LAN B after it came back");
  reg_read("TX.CANCELS", value);
  $display("MEASURE lan_disable_cancels %0d, copies on LAN B after its return %0d", value, later_b);
  check(value > 0, "no queued copy was made stale by a new state");
  reg_expect("TX.IRQ_STATUS", 32'h20, 32'h30);
  reg_expect("TX.UNDERRUNS_A", 0);
  reg_expect("TX.UNDERRUNS_B", 0);
  reg_expect("TX.HOST_FRAMES", host_load_frames);
endtask

// ===========================================================================
// Reset of each domain alone in mid-traffic, and an access in the first
// cycle after it
// ===========================================================================

// Drives one host frame on the stream by hand, with tvalid high from the
// current edge on; the stream source must be idle.
task automatic axis_drive_now(bytes_t data, logic [11:0] user, output bit ready_first);
  int beats;
  beats       = (data.size() + 3) / 4;
  ready_first = 0;
  for (int beat = 0; beat < beats; beat++) begin
    logic [31:0] word;
    logic [ 3:0] keep;
    word = '0;
    keep = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (4 * beat + lane < data.size()) begin
        word[8*lane+:8] = data[4*beat+lane];
        keep[lane]      = 1'b1;
      end
    end
    host_tx_if.tvalid <= 1'b1;
    host_tx_if.tdata  <= word;
    host_tx_if.tkeep  <= keep;
    host_tx_if.tlast  <= (beat == beats - 1);
    host_tx_if.tuser  <= user;
    @(posedge core_clk);
    if (beat == 0) ready_first = host_tx_if.tready === 1'b1;
    while (host_tx_if.tready !== 1'b1) @(posedge core_clk);
  end
  host_tx_if.tvalid <= 1'b0;
  host_tx_if.tlast  <= 1'b0;
endtask

// A frame on one receive port is cut by a reset of that port, which lasts
// until the frame has ended; the next frame's first preamble byte is sampled
// in the first cycle after the reset. The specification leaves open whether
// that frame is received, so either outcome passes, if it is whole.
task automatic rx_reset_first_frame(int port, int ordinal, output bit received);
  gmii_rx_item cut;
  gmii_rx_item first;
  logic [31:0] good;
  rx_listener listener;

  cut     = make_item(plain_frame(86 + port, ordinal, 400), "cut by reset");
  cut.ifg = 1;
  first   = make_item(plain_frame(88 + port, ordinal, 80, DROP_MAC), "first after reset");
  rx_driver[port].push(cut);
  while (cut.t_sfd == 0.0) @(posedge core_clk);
  repeat (200) @(posedge (port == 0 ? rx_clk_a : rx_clk_b));
  if (port == 0) rx_a_if.rst_n <= 1'b0;
  else rx_b_if.rst_n <= 1'b0;
  while (!cut.done) @(posedge core_clk);

  // release on the next edge; the driver starts the frame on the falling edge after it
  listener                 = rx_driver[port].listener;
  rx_driver[port].listener = null;
  @(posedge (port == 0 ? rx_clk_a : rx_clk_b));
  if (port == 0) rx_a_if.rst_n <= 1'b1;
  else rx_b_if.rst_n <= 1'b1;
  model.rx_reset_end[port] = $realtime;
  first.not_before         = $realtime;
  rx_driver[port].push(first);
  wait_item_done(first);
  check(first.t_start - model.rx_reset_end[port] < GMII_HALF_NS * 1.5, $sformatf(
        "port %0d: first frame started %0.1f ns after the reset",
        port,
        first.t_start - model.rx_reset_end[port]
        ));
  rx_driver[port].listener = listener;
  wait_ns(2_000.0);

  // received whole and counted, or not seen at all
  reg_read(port == 0 ? "RX_GOOD_A" : "RX_GOOD_B", good);
  received = good == model.counted("RX_GOOD", port) + 1;
  if (received) begin
    real guard;
    guard                = model.reset_guard_ns;
    model.reset_guard_ns = 0.0;
    model.frame_end(first);
    model.reset_guard_ns = guard;
  end
  check(good == model.counted("RX_GOOD", port), $sformatf(
        "port %0d: RX_GOOD %0d after the first frame, model %0d",
        port,
        good,
        model.counted(
            "RX_GOOD", port
        )
        ));
  check_counters();
endtask

// a transmit reset in mid-frame; a host frame and a trip arrive in the first
// core cycle after it ends
task automatic tx_reset_first_access(int port, int ordinal, output bit sent_on_reset_lan);
  host_tx_expect item;
  bytes_t        data;
  int            other;
  int            sent_before;
  other = 1 - port;

  // the reset falls into a frame on the wire, with more queued behind it
  host_load_stop();
  host_stream_drain();
  wait_long_burst(port == 0 ? 2'b01 : 2'b10);
  tx_check.allow_cut(port);
  tx_reset(port, 1 + 2 * ordinal, 0);

  // the first core cycle after the release
  data      = ethernet(HOST_MAC, node_mac(640 + ordinal), 16'h88B5, 120, 8'(ordinal));
  item      = new();
  item.id   = host_tx_ordinal++;
  item.data = data;
  item.user = 12'h003;
  item.seq  = -1;
  trip[0]   = 1'b1;
  tx_check.trip_edge(0, $realtime);
  void'(host_source.queue_frame(data, item.user));
  lan_lost(port);
  if (other == 0) tx_check.host_queue_a.push_back(item);
  else tx_check.host_queue_b.push_back(item);
  tx_check.optional_host[port] = item;
  sent_before                  = tx_check.optional_sent[port];
  host_load_frames++;
  wait_ns(60.0);
  trip[0] = 1'b0;
  host_stream_drain();

  // the LAN comes back within a few microseconds
  wait_lan_status(32'h0000_0003, 32'h0000_0003, 3_000.0, "LAN after its transmit reset");
  wait_host_sent(other);
  wait_ns(2_000.0);
  sent_on_reset_lan            = tx_check.optional_sent[port] > sent_before;
  tx_check.optional_host[port] = null;
  host_expect_lans             = 2'b11;
  check(tx_check.cuts[port] == ordinal + 1, $sformatf(
        "LAN %0d: %0d cut bursts after its reset", port, tx_check.cuts[port]));
  tx_check.cut_allowed[port] = 0;
  host_load(400, 1518);
endtask

task automatic test_tx_reset_domains();
  gmii_rx_item        item_a;
  gmii_rx_item        item_b;
  bit                 outcome;
  bit                 ready_first;
  logic        [31:0] value;
  realtime            t_reset;
  realtime            t_back;
  string              outcomes;

  tx_check.log_pub        = 1;
  tx_check.unique_seq     = 1;
  tx_check.max_copy_index = 0;
  tx_check.trip_limit_ns  = 1.0e9;
  outcomes                = "";
  cls_write_entry(CLS_TABLE_CLASS, 0, {DROP_MAC, 64'h0}, {48'hFFFF_FFFF_FFFF, 64'h0}, 1, 0);
  lans_up();
  pub_setup(0, "tpl_small", 2'b11, 64'd20_000, 64'd100_000, 2, 0);
  trip_event(0, 0);
  host_load(400, 1518);
  wait_ns(20_000.0);

  // receive resets, with both LANs sending
  for (int port = 0; port < 2; port++) begin
    rx_reset_first_frame(port, port, outcome);
    outcomes = {
      outcomes, $sformatf(" rx_%s=%s", port == 0 ? "A" : "B", outcome ? "received" : "dropped")
    };
    for (int frame = 0; frame < 4; frame++) begin
      void'(rx_driver[0].queue_frame(prp_frame(87, 16'(port * 8 + frame), 0, 100), 7, 12));
      void'(rx_driver[1].queue_frame(prp_frame(87, 16'(port * 8 + frame), 1, 100), 7, 12));
    end
    drain();
  end

  // transmit resets, with both ports receiving
  for (int port = 0; port < 2; port++) begin
    traffic_around_reset(10 + port, item_a, item_b);
    tx_reset_first_access(port, 0, outcome);
    t_back = $realtime;
    outcomes = {
      outcomes, $sformatf(" tx_%s=%s", port == 0 ? "A" : "B", outcome ? "sent" : "not sent")
    };
    wait_item_done(item_a);
    wait_item_done(item_b);
    drain();
    wait_ns(20_000.0);
  end

  // A frame is logged when it ends, so a busy LAN may end none within two of
  // the longest bursts with their gaps.
  while ($realtime < t_back + 2.0 * 8.0 * (1538 + 12) + 1_000.0) @(posedge core_clk);
  check(frames_after(0, t_back) > 0 && frames_after(1, t_back) > 0,
        "a LAN sends nothing after its transmit reset");

  // core reset with frames on both wires and both ports receiving; in the
  // first cycle after it a register write and read, a host frame and a trip
  host_load_stop();
  host_stream_drain();
  traffic_around_reset(12, item_a, item_b);
  wait_long_burst(2'b11);
  tx_check.allow_cut(0);
  tx_check.allow_cut(1);
  fork
    core_reset(3, 1);
    begin
      @(posedge core_rst_n);
      t_reset = $realtime;
      trip[0] = 1'b1;
      axis_drive_now(ethernet(HOST_MAC, node_mac(650), 16'h88B5, 100, 8'h65), 12'h003, ready_first);
      trip[0] = 1'b0;
    end
  join
  check(!ready_first, "tready high in the first cycle after the core reset");
  wait_item_done(item_a);
  wait_item_done(item_b);
  wait_ns(3_000.0);
  tx_check.core_reset();
  host_expect_lans = 2'b11;
  host_tx_next_seq = 0;
  reg_expect("TX.LAN_STATUS", 32'h0, 32'h3);
  reg_expect("TX.HOST_DISCARDS", 1);
  reg_expect("TX.HOST_FRAMES", 0);
  reg_expect("PUB.EVENTS", 0);
  foreach (tx_check.pub_log[index]) begin
    check(tx_check.pub_log[index].t_en < t_reset, "a publication frame after the core reset");
  end
  check_counters();

  // the block works from its reset state
  lans_up();
  pub_setup(0, "tpl_small", 2'b11, 64'd20_000, 64'd100_000, 2, 0);
  trip_event(0, 0);
  host_load_frames = 0;
  host_load(60, 1518);
  for (int frame = 0; frame < 4; frame++) begin
    void'(rx_driver[0].queue_frame(prp_frame(89, 16'(frame), 0, 100), 7, 12));
    void'(rx_driver[1].queue_frame(prp_frame(89, 16'(frame), 1, 100), 7, 12));
  end
  wait_ns(50_000.0);
  host_load_stop();
  wait_tx_idle();
  reg_write("PUB.DISABLE", 0);
  wait_ns(5_000.0);
  check(
      tx_check.pubs[0].next_sq[0] == tx_check.pubs[0].next_sq[1] && tx_check.pubs[0].next_sq[0] > 0,
      "copies after the core reset not on both LANs");
  reg_expect("TX.HOST_FRAMES", host_load_frames);
  $display("MEASURE reset_first_access_outcomes%s", outcomes);
endtask
