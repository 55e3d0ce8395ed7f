// =============================================================================
// tbr_tb_model_pkg.sv : transaction-level reference model and scoreboard
// =============================================================================

package tbr_tb_model_pkg;

  import tbr_tb_pkg::*;

  timeunit 1ns; timeprecision 1fs;

  localparam real CORE_PERIOD_NS = 1.739130;
  localparam int RING_WORDS = 4096;
  localparam int RING_FRAMES = 256;
  localparam int FRAME_CARRIED = 1536;

  // ===========================================================================
  // Time of the block
  // ===========================================================================

  // PTP and monotonic time as the block counts them: zero in reset, and k - 3
  // rate steps after the k-th core edge with the reset released
  class time_model;
    realtime epoch;
    real     ns_per_cycle;
    longint  ptp_offset_ns;  // PTP time minus monotonic time, both in whole ns

    // rate segments since the reset: start moment, monotonic time there, rate
    realtime segment_start[$];
    real     segment_mono [$];
    real     segment_rate [$];

    function new();
      ns_per_cycle  = 1.0 + real'(32'hBD37_A6F5) / 4294967296.0;
      ptp_offset_ns = 0;
    endfunction

    function real cycles_at(realtime when);
      return (when - epoch) / CORE_PERIOD_NS;
    endfunction

    // steps of PTP time: the write window and the offsets on either side
    realtime step_from    [$];
    realtime step_to      [$];
    longint  step_before  [$];
    longint  step_after   [$];

    // back to the reset rate, as after a core reset
    function void restart();
      ns_per_cycle = 1.0 + real'(32'hBD37_A6F5) / 4294967296.0;
      segment_start.delete();
      segment_mono.delete();
      segment_rate.delete();
      step_from.delete();
      step_to.delete();
      step_before.delete();
      step_after.delete();
    endfunction

    // A step of PTP time applied in one cycle between two moments. The
    // offset moves by exactly the step, since monotonic time is not stepped.
    function void ptp_step(realtime from, realtime to, longint step_ns);
      step_from.push_back(from);
      step_to.push_back(to);
      step_before.push_back(ptp_offset_ns);
      ptp_offset_ns += step_ns;
      step_after.push_back(ptp_offset_ns);
    endfunction

    // PTP offset in force at a moment. A capture that may fall on either
    // side of a step also gives the offset before it; else both are equal.
    function longint offset_at(realtime when, output longint other);
      for (int index = step_from.size() - 1; index >= 0; index--) begin
        if (when > step_to[index] + 20.0) begin
          other = step_after[index];
          return step_after[index];
        end
        if (when >= step_from[index] - 20.0) begin
          other = step_before[index];
          return step_after[index];
        end
      end
      if (step_from.size() > 0) begin
        other = step_before[0];
        return step_before[0];
      end
      other = ptp_offset_ns;
      return ptp_offset_ns;
    endfunction

    // a new rate in force from a moment on; both clocks follow it
    function void rate_change(realtime when, real rate);
      real mono;
      mono = mono_at(when);
      segment_start.push_back(when);
      segment_mono.push_back(mono);
      segment_rate.push_back(rate);
      ns_per_cycle = rate;
    endfunction

    // monotonic time at a moment between core edges, interpolated
    function real mono_at(realtime when);
      real cycles;
      for (int index = segment_start.size() - 1; index >= 0; index--) begin
        if (when >= segment_start[index]) begin
          return segment_mono[index]
              + (when - segment_start[index]) / CORE_PERIOD_NS * segment_rate[index];
        end
      end
      cycles = cycles_at(when);
      if (cycles < 0.0) cycles = 0.0;
      return cycles * (1.0 + real'(32'hBD37_A6F5) / 4294967296.0);
    endfunction

    // the moment at which monotonic time reaches a value
    function realtime sim_at(real mono);
      real nominal;
      for (int index = segment_start.size() - 1; index >= 0; index--) begin
        if (mono >= segment_mono[index]) begin
          return segment_start[index]
              + (mono - segment_mono[index]) / segment_rate[index] * CORE_PERIOD_NS;
        end
      end
      nominal = 1.0 + real'(32'hBD37_A6F5) / 4294967296.0;
      return epoch + mono / nominal * CORE_PERIOD_NS;
    endfunction

    function longint unsigned mono_ms_at(realtime when);
      return longint'($floor(mono_at(when) / 1.0e6));
    endfunction
  endclass

  // ===========================================================================
  // Classification tables
  // ===========================================================================

  class cls_entry;
    logic [111:0] key;
    logic [111:0] mask;
    bit           enable;
    bit           to_host;
    bit           express;
    logic [  2:0] tclass;
  endclass

  typedef struct {
    bit         hit;
    int         entry;
    bit         to_host;
    bit         express;
    logic [2:0] tclass;
    bit         sub_valid;
    int         sub;
  } cls_outcome_t;

  // search key of the header extract; bytes a short frame lacks read as zero
  function automatic logic [111:0] frame_key(bytes_t frame);
    logic [47:0] destination;
    logic        has_tag;
    logic [15:0] tci;
    logic [15:0] ethertype;
    logic [31:0] payload;
    int          offset;
    destination = get48(frame, 0);
    has_tag     = get16(frame, 12) == 16'h8100;
    tci         = has_tag ? get16(frame, 14) : 16'h0000;
    offset      = has_tag ? 16 : 12;
    ethertype   = get16(frame, offset);
    payload     = {get16(frame, offset + 2), get16(frame, offset + 4)};
    return {destination, has_tag, tci[11:0], tci[15:13], ethertype, payload};
  endfunction

  // ===========================================================================
  // Duplicate-discard node state
  // ===========================================================================

  class node_state;
    bit          valid;
    logic [47:0] mac;
    logic [15:0] last;
    logic [15:0] base;
    logic [63:0] seen;  // bit s mod 64
    logic [63:0] stored;
    bit          trial;
    logic [15:0] tbase;
    logic [63:0] tseen                 [2];  // bit s mod the trial size, one bitmap per LAN
    logic [63:0] tstored;
    logic [15:0] tlast;  // table time of the latest trial decision
  endclass

  // rows of the decision table
  typedef enum int {
    DD_BYPASS,
    DD_N1,
    DD_N2,
    DD_C1,
    DD_C2,
    DD_C3,
    DD_C4,
    DD_C5
  } dd_case_e;

  // CRC-8 of the MAC, first byte first, most significant bit first
  function automatic logic [7:0] mac_hash(logic [47:0] mac, logic [7:0] polynomial);
    logic [7:0] value;
    value = 8'h00;
    for (int index = 5; index >= 0; index--) begin
      value = value ^ mac[8*index+:8];
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (value[7]) value = (value << 1) ^ polynomial;
        else value = value << 1;
      end
    end
    return value;
  endfunction

  // ===========================================================================
  // Host expectations
  // ===========================================================================

  class host_expect;
    int                 id;
    realtime            t_end;
    int                 port;
    bit                 prp;
    bit                 either_port;  // the copy of either port may arrive
    logic        [31:0] header                                             [4];
    logic        [31:0] other_header                                       [4];
    real                stamp_ns;  // ideal stamp minus the PTP offset
    real                other_stamp_ns;
    longint             offset_ns;  // PTP offset at the SFD, and across a step
    longint             offset_alt_ns;
    longint             other_offset_ns;
    longint             other_offset_alt_ns;
    bytes_t             data;
    gmii_rx_item        item;
    gmii_rx_item        other_item;
    string              what;
  endclass

  // ===========================================================================
  // Subscription supervision model
  // ===========================================================================

  typedef enum int {
    WALK_GOOD,
    WALK_MALFORMED,
    WALK_CUT_OFF
  } walk_outcome_e;

  class sub_state;
    // configuration
    bit                     enable;
    logic            [ 7:0] pdu_tag;
    logic            [ 7:0] dataset_tag;
    int                     members;
    logic            [15:0] position                                                [32];

    // state
    bit                     known;
    logic            [31:0] stnum;
    logic            [31:0] sqnum;
    logic            [31:0] dataset;
    logic            [ 2:0] quality;  // [0] valid, [1] expired, [2] out of sequence
    bit                     running;
    longint unsigned        deadline_us;
    longint unsigned        deadline_late_us;  // with the commit as late as it can be
    realtime                t_commit;

    function new();
      pdu_tag     = 8'h61;
      dataset_tag = 8'hAB;
      quality     = 0;
      dataset     = 0;
      stnum       = 0;
      sqnum       = 0;
    endfunction
  endclass

  class sub_event;
    int          sub;
    int          cause;  // 0 frame, 1 expiry, 2 configuration commit
    logic [ 2:0] quality;
    logic [31:0] dataset;
    real         stamp_ns;  // minus the PTP offset; frame events only
    real         other_stamp_ns;
    real         stamp_lo_ns;  // expiry and configuration: the window of the change
    real         stamp_hi_ns;
    longint      offset_ns;
    longint      offset_alt_ns;
  endclass

  class walk_result;
    walk_outcome_e        outcome;
    logic          [31:0] tal;
    logic          [31:0] stnum;
    logic          [31:0] sqnum;
    logic          [31:0] dataset;
  endclass

  // the commit of a frame after its last byte on the wire, at the latest
  localparam real COMMIT_LATE_NS = 250.0;

  // the visit of a slot with all 128 subscriptions and commits meanwhile
  localparam real EXPIRY_SLACK_NS = 160.0 * CORE_PERIOD_NS;

  localparam int EVENT_DEPTH = 32;

  // bytes from the SFD to the PDU of a tagged frame, and the walker behind
  localparam real WALK_START_NS = 500.0;

  class gsub_model;
    time_model clock;
    sub_state  subs          [128];
    sub_event  events        [  $];
    longint    count[string];
    int        commits;
    bit        overflow;  // a push found the queue full
    int        dropped;

    // a frame of this subscription whose walk started before 'abort_from'
    // and which ends after 'abort_to' meets a configuration commit
    int        abort_sub;
    realtime   abort_from;
    realtime   abort_to;
    int        aborted;

    // a test that keeps its own account of the queue lifts the depth
    int        depth;

    function new(time_model clock);
      this.clock = clock;
      depth      = EVENT_DEPTH;
      reset();
    endfunction

    function void reset();
      for (int index = 0; index < 128; index++) subs[index] = new();
      events.delete();
      count.delete();
      overflow  = 0;
      dropped   = 0;
      abort_sub = -1;
    endfunction

    function void bump(string name);
      if (count.exists(name)) count[name]++;
      else count[name] = 1;
    endfunction

    function longint unsigned counted(string name);
      return count.exists(name) ? count[name] : 0;
    endfunction

    function longint unsigned now_us(realtime when);
      return longint'($floor(clock.mono_at(when) / 1000.0));
    endfunction

    // ------------------------------------------------------------------------
    // BER walk of one frame, bytes as carried with the FCS
    // ------------------------------------------------------------------------

    // reads identifier and length at 'at'; returns 0 when the form is refused
    function bit read_header(bytes_t frame, int at, output int id, output int header,
                             output longint length, output bit cut);
      int octets;
      cut = 0;
      if (at + 1 >= frame.size()) begin
        cut = 1;
        return 1;
      end
      id = frame[at];
      if (frame[at+1] < 8'h80) begin
        length = frame[at+1];
        header = 2;
        return 1;
      end
      octets = frame[at+1] & 8'h7F;
      if (octets == 0 || octets > 4) return 0;
      if (at + 1 + octets >= frame.size()) begin
        cut = 1;
        return 1;
      end
      length = 0;
      for (int index = 0; index < octets; index++) length = (length << 8) | frame[at+2+index];
      header = 2 + octets;
      return 1;
    endfunction

    function bit read_integer(bytes_t frame, int at, longint length, output logic [31:0] value);
      value = 0;
      if (length < 1 || length > 5) return 0;
      if (length == 5 && frame[at] != 8'h00) return 0;
      if (length < 5 && frame[at][7]) return 0;
      for (int index = 0; index < length; index++) value = (value << 8) | frame[at+index];
      return 1;
    endfunction

    function walk_result walk(bytes_t frame, sub_state setup);
      walk_result result;
      int         start;
      int         id;
      int         header;
      longint     length;
      bit         cut;
      int         pdu_end;
      int         at;
      int         member;
      bit         seen_tal;
      bit         seen_st;
      bit         seen_sq;
      bit         dataset_done;

      result         = new();
      result.outcome = WALK_MALFORMED;
      result.dataset = 0;
      start          = (get16(frame, 12) == 16'h8100) ? 26 : 22;
      if (get16(frame, start - 10) != 16'h88B8) return result;
      if (start >= frame.size()) begin
        result.outcome = WALK_CUT_OFF;
        return result;
      end
      if (frame[start] != setup.pdu_tag) return result;
      if (!read_header(frame, start, id, header, length, cut)) return result;
      if (cut) begin
        result.outcome = WALK_CUT_OFF;
        return result;
      end
      pdu_end = start + header + int'(length);
      if (pdu_end > frame.size() - 4) begin
        result.outcome = WALK_CUT_OFF;
        return result;
      end

      // level 1: elements of the PDU
      at           = start + header;
      member       = 0;
      seen_tal     = 0;
      seen_st      = 0;
      seen_sq      = 0;
      dataset_done = 0;
      while (at < pdu_end) begin
        int element_end;
        if (!read_header(frame, at, id, header, length, cut) || cut) return result;
        if ((id & 8'h1F) == 8'h1F) return result;
        element_end = at + header + int'(length);
        if (element_end > pdu_end) return result;
        if (id == 8'h81 || id == 8'h85 || id == 8'h86) begin
          logic [31:0] value;
          if (!read_integer(frame, at + header, length, value)) return result;
          if (id == 8'h81) begin
            if (seen_tal) return result;
            seen_tal   = 1;
            result.tal = value;
          end else if (id == 8'h85) begin
            if (seen_st) return result;
            seen_st      = 1;
            result.stnum = value;
          end else begin
            if (seen_sq) return result;
            seen_sq      = 1;
            result.sqnum = value;
          end
        end else if (id == setup.dataset_tag && !dataset_done) begin
          dataset_done = 1;
          if (!walk_dataset(frame, at + header, element_end, setup, member, result)) return result;
        end
        at = element_end;
      end
      if (!(seen_tal && seen_st && seen_sq)) return result;
      if (member < setup.members) return result;
      result.outcome = WALK_GOOD;
      return result;
    endfunction

    // level 2 and 3; 'member' is the next configured member to find
    function bit walk_dataset(bytes_t frame, int first, int last, sub_state setup, inout int member,
                              walk_result result);
      int     at;
      int     element;
      int     id;
      int     header;
      longint length;
      bit     cut;
      at      = first;
      element = 0;
      while (at < last) begin
        int element_end;
        if (!read_header(frame, at, id, header, length, cut) || cut) return 0;
        if ((id & 8'h1F) == 8'h1F) return 0;
        element_end = at + header + int'(length);
        if (element_end > last) return 0;
        if (member < setup.members && setup.position[member][7:0] == element) begin
          if (!setup.position[member][15]) begin
            if (id != 8'h83 || length != 1) return 0;
            result.dataset[member] = frame[at+header] != 0;
            member++;
          end else begin
            int inner;
            int inner_at;
            if (!id[5]) return 0;
            inner    = 0;
            inner_at = at + header;
            while (inner_at < element_end) begin
              int inner_end;
              if (!read_header(frame, inner_at, id, header, length, cut) || cut) return 0;
              if ((id & 8'h1F) == 8'h1F) return 0;
              inner_end = inner_at + header + int'(length);
              if (inner_end > element_end) return 0;
              if (member < setup.members && setup.position[member][15]
                  && setup.position[member][7:0] == element
                  && setup.position[member][14:8] == inner) begin
                if (id != 8'h83 || length != 1) return 0;
                result.dataset[member] = frame[inner_at+header] != 0;
                member++;
              end
              inner++;
              inner_at = inner_end;
            end
            // a nested member of this element that the walk passed
            if (member < setup.members && setup.position[member][7:0] == element) return 0;
          end
        end
        element++;
        at = element_end;
      end
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // Supervision
    // ------------------------------------------------------------------------

    function logic [31:0] next_of(logic [31:0] value);
      return (value == 32'hFFFF_FFFF) ? 32'd1 : value + 1;
    endfunction

    function void push(int sub, int cause, real stamp_ns, realtime when = 0.0,
                       real stamp_hi_ns = 0.0);
      sub_event item;
      item             = new();
      item.sub         = sub;
      item.cause       = cause;
      item.quality     = subs[sub].quality;
      item.dataset     = subs[sub].dataset;
      item.stamp_ns    = stamp_ns;
      item.stamp_lo_ns = stamp_ns;
      item.stamp_hi_ns = (stamp_hi_ns > stamp_ns) ? stamp_hi_ns : stamp_ns;
      item.offset_ns   = clock.offset_at(when, item.offset_alt_ns);
      if (events.size() >= depth) begin
        overflow = 1;
        dropped++;
        return;
      end
      events.push_back(item);
    endfunction

    // expiries due before a moment, in deadline order
    function void expire_until(realtime when);
      longint unsigned now;
      now = now_us(when);
      forever begin
        int              first;
        longint unsigned earliest;
        first = -1;
        foreach (subs[index]) begin
          if (subs[index].running && subs[index].deadline_us <= now
              && (first < 0 || subs[index].deadline_us < earliest)) begin
            first    = index;
            earliest = subs[index].deadline_us;
          end
        end
        if (first < 0) break;
        subs[first].running    = 0;
        subs[first].quality[0] = 0;
        subs[first].quality[1] = 1;
        bump("CNT_EXPIRED");
        push(first, 1, real'(earliest) * 1000.0, clock.sim_at(real'(earliest) * 1000.0),
             real'(subs[first].deadline_late_us) * 1000.0 + EXPIRY_SLACK_NS);
      end
    endfunction

    // a frame taken by supervision: subscription, good status, sub_accept
    function void frame_taken(int sub, bytes_t frame, realtime t_end, real stamp_ns,
                              realtime t_sfd = 0.0);
      sub_state          state;
      walk_result        result;
      logic       [ 2:0] old_quality;
      logic       [31:0] old_dataset;
      logic       [31:0] tal;
      bit                out_of_sequence;
      state = subs[sub];
      if (!state.enable) return;
      if (sub == abort_sub && t_sfd + WALK_START_NS < abort_from && t_end > abort_to) begin
        aborted++;
        return;
      end
      expire_until(t_end);
      result = walk(frame, state);
      if (result.outcome == WALK_MALFORMED) begin
        bump("CNT_MALFORMED");
        return;
      end
      if (result.outcome == WALK_CUT_OFF) begin
        bump("CNT_CUTOFF");
        return;
      end
      if (state.known && result.stnum == state.stnum && result.sqnum == state.sqnum) return;
      out_of_sequence = state.known &&
          !(result.stnum == state.stnum && result.sqnum == next_of(state.sqnum)) &&
          !(result.stnum == next_of(state.stnum) && result.sqnum == 0);
      if (out_of_sequence) bump("CNT_OUT_OF_SEQ");
      old_quality = state.quality;
      old_dataset = state.dataset;
      state.known = 1;
      state.stnum = result.stnum;
      state.sqnum = result.sqnum;
      state.dataset = result.dataset;
      state.quality = {out_of_sequence, 1'b0, 1'b1};
      tal = (result.tal == 0) ? 1 : ((result.tal > 2_097_151) ? 2_097_151 : result.tal);
      state.running = 1;
      state.deadline_us = now_us(t_end) + 1000 * longint'(tal);
      state.deadline_late_us = now_us(t_end + COMMIT_LATE_NS) + 1000 * longint'(tal);
      state.t_commit = t_end;
      commits++;
      if (state.quality != old_quality || state.dataset != old_dataset) begin
        push(sub, 0, stamp_ns, t_sfd);
      end
    endfunction

    // a configuration commit resets the state of the subscription
    function void configure(int sub, bit enable, int members, logic [15:0] position[32],
                            logic [7:0] pdu_tag, logic [7:0] dataset_tag,
                            realtime from = 0.0, realtime to = 0.0);
      sub_state state;
      state = subs[sub];
      if (state.quality != 0 || state.dataset != 0) begin
        state.quality = 0;
        state.dataset = 0;
        push(sub, 2, clock.mono_at(from), from, clock.mono_at(to));
      end
      state.enable      = enable;
      state.members     = members;
      state.position    = position;
      state.pdu_tag     = pdu_tag;
      state.dataset_tag = dataset_tag;
      state.known       = 0;
      state.running     = 0;
    endfunction

    // expiry moment of a subscription in simulation time
    function realtime expiry_time(int sub);
      return clock.sim_at(real'(subs[sub].deadline_us) * 1000.0);
    endfunction
  endclass

  // ===========================================================================
  // Receive-path model
  // ===========================================================================

  class rx_model extends rx_listener;
    time_model       clock;
    gsub_model       supervision;

    // configuration mirrors
    cls_entry        class_table       [ 64];
    cls_entry        sub_table         [128];
    longint unsigned forget_ms;
    int              headroom_words;
    int              trial_size;  // sequence numbers of the trial window
    int              phy_delay_ns      [  2];

    // duplicate-discard and ring state
    node_state       bank0             [256] [4];
    node_state       bank1             [256] [4];
    node_state       stash             [ 16];
    bit              dd_enable;
    int              ring_words        [  2];
    int              ring_frames       [  2];
    bit              host_held;
    host_expect      expected          [  $];
    int              next_expect;

    // reset bookkeeping
    realtime         core_reset_end;
    realtime         rx_reset_end      [  2];
    bit              core_in_reset;
    real             reset_guard_ns;
    real             ambiguity_ns;
    real             dd_judge_delay_ns;

    // counters of the block, by name and port
    longint          count[string];

    // last decisions, for the tests to inspect
    dd_case_e        last_case         [  2];
    int              frames_seen;
    int              swaps;

    function new();
      clock             = new();
      supervision       = new(clock);
      ambiguity_ns      = 8.0;
      dd_judge_delay_ns = 12.0 * CORE_PERIOD_NS;
      reset_guard_ns    = 1000.0;
      for (int index = 0; index < 64; index++) class_table[index] = new();
      for (int index = 0; index < 128; index++) sub_table[index] = new();
      reset();
    endfunction

    // state after a core reset
    function void reset();
      if (supervision != null) supervision.reset();
      foreach (class_table[index]) class_table[index].enable = 0;
      foreach (sub_table[index]) sub_table[index].enable = 0;
      for (int set = 0; set < 256; set++) begin
        for (int way = 0; way < 4; way++) begin
          bank0[set][way] = new();
          bank1[set][way] = new();
        end
      end
      foreach (stash[index]) stash[index] = new();
      dd_enable = 1;
      count.delete();
      expected.delete();
      clock.ptp_offset_ns = 0;
      clock.restart();
      forget_ms           = 400;
      trial_size          = 64;
      headroom_words      = 3200;
      phy_delay_ns[0]     = 0;
      phy_delay_ns[1]     = 0;
      ring_words[0]       = 0;
      ring_words[1]       = 0;
      ring_frames[0]      = 0;
      ring_frames[1]      = 0;
    endfunction

    // Called on the core edge at which the testbench releases the reset. The
    // next edge is the block's edge 1.
    function void core_released(realtime when);
      clock.epoch    = when + 3.0 * CORE_PERIOD_NS;
      core_reset_end = when;
      core_in_reset  = 0;
    endfunction

    function string counter_name(string name, int port);
      if (port < 0) return name;
      return $sformatf("%s_%s", name, port == 0 ? "A" : "B");
    endfunction

    function void bump(string name, int port, int amount = 1);
      string key;
      key = counter_name(name, port);
      if (count.exists(key)) count[key] += amount;
      else count[key] = amount;
    endfunction

    function longint unsigned counted(string name, int port);
      string key;
      key = counter_name(name, port);
      return count.exists(key) ? count[key] : 0;
    endfunction

    // -------------------------------------------------------------------------
    // Classification
    // -------------------------------------------------------------------------

    function cls_outcome_t classify(bytes_t frame);
      cls_outcome_t         outcome;
      logic         [111:0] key;
      key               = frame_key(frame);
      outcome.hit       = 0;
      outcome.entry     = 0;
      outcome.to_host   = 1;
      outcome.express   = 0;
      outcome.tclass    = 0;
      outcome.sub_valid = 0;
      outcome.sub       = 0;
      for (int index = 0; index < 64; index++) begin
        if (class_table[index].enable && ((key ^ class_table[index].key) & class_table[index].mask)
            == '0) begin
          outcome.hit     = 1;
          outcome.entry   = index;
          outcome.to_host = class_table[index].to_host;
          outcome.express = class_table[index].express;
          outcome.tclass  = class_table[index].tclass;
          break;
        end
      end
      for (int index = 0; index < 128; index++) begin
        if (sub_table[index].enable && ((key ^ sub_table[index].key) & sub_table[index].mask)
            == '0) begin
          outcome.sub_valid = 1;
          outcome.sub       = index;
          break;
        end
      end
      return outcome;
    endfunction

    // every frame that reaches the core presents one header to the search
    function void count_search(bytes_t frame);
      cls_outcome_t outcome;
      outcome = classify(frame);
      bump(outcome.hit ? "CLS_HIT" : "CLS_MISS", -1);
      if (outcome.sub_valid) bump("CLS_SUB", -1);
    endfunction

    // -------------------------------------------------------------------------
    // PRP trailer
    // -------------------------------------------------------------------------

    // frame as carried, FCS included; LSDUsize is L - 22 for a frame tagged
    // with TPID 0x8100 and L - 18 for any other
    virtual function bit is_prp(bytes_t frame, output logic [15:0] seq, output logic [3:0] lan_id);
      int          size;
      logic [11:0] lsdu;
      bit          has_tag;
      size   = frame.size() - 4;
      seq    = 0;
      lan_id = 0;
      if (size < 20) return 0;
      if (get16(frame, size - 2) != 16'h88FB) return 0;
      lsdu   = {frame[size-4][3:0], frame[size-3]};
      has_tag = get16(frame, 12) == 16'h8100;
      if (lsdu != (has_tag ? size - 18 : size - 14)) return 0;
      seq    = get16(frame, size - 6);
      lan_id = frame[size-4][7:4];
      return 1;
    endfunction

    // -------------------------------------------------------------------------
    // Duplicate discard
    // -------------------------------------------------------------------------

    function bit live(node_state node, logic [15:0] now);
      logic [15:0] age;
      age = now - node.last;
      return node.valid && age <= forget_ms;
    endfunction

    function bit free(node_state node, logic [15:0] now);
      return !node.valid || !live(node, now);
    endfunction

    function void clear_node(node_state node);
      node.valid   = 0;
      node.trial   = 0;
      node.seen    = 0;
      node.stored  = 0;
      node.tseen   = '{64'h0, 64'h0};
      node.tstored = 0;
    endfunction

    // the entry holding a MAC, or null
    function node_state find_node(logic [47:0] mac);
      logic [7:0] set0;
      logic [7:0] set1;
      set0 = mac_hash(mac, 8'h07);
      set1 = mac_hash(mac, 8'h1D);
      for (int way = 0; way < 4; way++) begin
        if (bank0[set0][way].valid && bank0[set0][way].mac == mac) return bank0[set0][way];
        if (bank1[set1][way].valid && bank1[set1][way].mac == mac) return bank1[set1][way];
      end
      foreach (stash[index]) if (stash[index].valid && stash[index].mac == mac) return stash[index];
      return null;
    endfunction

    // placement of a new node: the set with more free ways, bank 0 on a tie,
    // its lowest free way, else the lowest free stash entry
    function node_state allocate(logic [47:0] mac, logic [15:0] now);
      logic [7:0] set0;
      logic [7:0] set1;
      int         free0;
      int         free1;
      set0  = mac_hash(mac, 8'h07);
      set1  = mac_hash(mac, 8'h1D);
      free0 = 0;
      free1 = 0;
      for (int way = 0; way < 4; way++) begin
        if (free(bank0[set0][way], now)) free0++;
        if (free(bank1[set1][way], now)) free1++;
      end
      if (free0 > 0 && free0 >= free1) begin
        for (int way = 0; way < 4; way++) if (free(bank0[set0][way], now)) return bank0[set0][way];
      end
      if (free1 > 0) begin
        for (int way = 0; way < 4; way++) if (free(bank1[set1][way], now)) return bank1[set1][way];
      end
      foreach (stash[index]) if (free(stash[index], now)) return stash[index];
      return null;
    endfunction

    function int stash_used();
      int used;
      used = 0;
      foreach (stash[index]) if (stash[index].valid) used++;
      return used;
    endfunction

    // the aging sweep has passed every entry: expired entries are gone
    function int sweep_all(logic [15:0] now);
      int removed;
      removed = 0;
      for (int set = 0; set < 256; set++) begin
        for (int way = 0; way < 4; way++) begin
          if (bank0[set][way].valid && !live(bank0[set][way], now)) begin
            clear_node(bank0[set][way]);
            removed++;
          end
          if (bank1[set][way].valid && !live(bank1[set][way], now)) begin
            clear_node(bank1[set][way]);
            removed++;
          end
        end
      end
      foreach (stash[index]) begin
        if (stash[index].valid && !live(stash[index], now)) begin
          clear_node(stash[index]);
          removed++;
        end
      end
      return removed;
    endfunction

    // decision table of the duplicate-discard unit
    virtual function dd_case_e dd_decide(logic [47:0] mac, logic [15:0] seq, int lan, bit stored,
                                         logic [15:0] now, output bit sub_accept,
                                         output bit host_accept);
      node_state        node;
      node_state        place;
      logic      [15:0] a;
      logic      [15:0] d;
      logic      [15:0] ta;
      logic      [15:0] td;
      logic      [15:0] quiet_age;
      logic      [15:0] trial_age;
      bit               open;
      bit               quiet;
      int               position;
      int               trial_position;

      sub_accept     = 1;
      host_accept    = 1;
      position       = seq % 64;
      trial_position = seq % trial_size;
      node           = find_node(mac);

      // new node
      if (node == null || !live(node, now)) begin
        place = allocate(mac, now);
        if (place == null) begin
          bump("TABLE_FULL", -1);
          return DD_N2;
        end
        if (node != null && node != place) clear_node(node);
        clear_node(place);
        place.valid            = 1;
        place.mac              = mac;
        place.base             = seq;
        place.seen[position]   = 1'b1;
        place.stored[position] = stored;
        place.last             = now;
        bump("NODE_NEW", -1);
        return DD_N1;
      end

      a  = seq - node.base;
      d  = node.base - seq;
      ta = seq - node.tbase;
      td = node.tbase - seq;

      // a trial confirms only once the node has been quiet for 100 ms, and a
      // trial without a decision for over 20 ms counts as closed
      quiet_age = now - node.last;
      trial_age = now - node.tlast;
      quiet     = quiet_age >= 16'd100;
      open      = node.trial && trial_age <= 16'd20;

      // main window
      if (d <= 63) begin
        sub_accept          = !node.seen[position];
        host_accept         = !node.stored[position];
        node.seen[position] = 1'b1;
        if (stored) node.stored[position] = 1'b1;
        node.trial = 0;
        node.last  = now;
        if (!sub_accept) bump("DUPLICATE", -1);
        return DD_C1;
      end

      // confirmation of the trial window by the other LAN
      if (open && td < trial_size && node.tseen[1-lan][trial_position] && quiet) begin
        sub_accept  = 0;
        host_accept = !node.tstored[trial_position];
        node.base   = node.tbase;
        node.seen   = 0;
        node.stored = 0;
        for (int back = 0; back < trial_size; back++) begin
          logic [15:0] number;
          number                 = node.tbase - 16'(back);
          node.seen[number%64]   = node.tseen[0][number%trial_size] | node.tseen[1][number%trial_size];
          node.stored[number%64] = node.tstored[number%trial_size];
        end
        node.seen[position] = 1'b1;
        if (stored) node.stored[position] = 1'b1;
        node.trial = 0;
        node.last  = now;
        bump("DUPLICATE", -1);
        return DD_C2;
      end

      // repeat inside the trial window
      if (open && td < trial_size) begin
        sub_accept = !(node.tseen[0][trial_position] | node.tseen[1][trial_position]);
        host_accept                     = !node.tstored[trial_position];
        node.tseen[lan][trial_position] = 1'b1;
        if (stored) node.tstored[trial_position] = 1'b1;
        node.tlast = now;
        bump("OUT_OF_WINDOW", -1);
        if (!sub_accept) bump("DUPLICATE", -1);
        return DD_C3;
      end

      // ahead of the window
      if (a >= 1 && a <= 32767) begin
        if (a >= 64) begin
          node.seen   = 0;
          node.stored = 0;
        end else begin
          for (int step = 1; step <= a; step++) begin
            node.seen[(node.base+16'(step))%64]   = 1'b0;
            node.stored[(node.base+16'(step))%64] = 1'b0;
          end
        end
        if (node.trial && ta >= 1 && ta <= 63) begin
          for (int back = 0; back < trial_size; back++) begin
            logic [15:0] number;
            if (back + ta > 63) continue;
            number = node.tbase - 16'(back);
            node.seen[number%64] |= node.tseen[0][number%trial_size]
                | node.tseen[1][number%trial_size];
            node.stored[number%64] |= node.tstored[number%trial_size];
          end
        end
        node.seen[position]   = 1'b1;
        node.stored[position] = stored;
        node.base             = seq;
        node.trial            = 0;
        node.last             = now;
        return DD_C4;
      end

      // behind the window: open or extend the trial window
      if (open && ta >= 1 && ta <= 32767) begin
        if (ta >= trial_size) begin
          node.tseen   = '{64'h0, 64'h0};
          node.tstored = 0;
        end else begin
          for (int step = 1; step <= ta; step++) begin
            node.tseen[0][(node.tbase+16'(step))%trial_size] = 1'b0;
            node.tseen[1][(node.tbase+16'(step))%trial_size] = 1'b0;
            node.tstored[(node.tbase+16'(step))%trial_size]  = 1'b0;
          end
        end
      end else begin
        node.tseen   = '{64'h0, 64'h0};
        node.tstored = 0;
        node.trial   = 1;
      end
      node.tbase                      = seq;
      node.tseen[lan][trial_position] = 1'b1;
      node.tstored[trial_position]    = stored;
      node.tlast                      = now;
      bump("OUT_OF_WINDOW", -1);
      return DD_C5;
    endfunction

    // -------------------------------------------------------------------------
    // Host ring
    // -------------------------------------------------------------------------

    // Keep rule of the ring at the frame end. The block decides a few cycles
    // after the testbench's end edge, and reads in between lower the fill, so
    // a fill near the threshold while the host reads cannot be predicted and
    // is refused as stimulus.
    function void ring_keep(int port, int carried, bit express, output bit kept,
                            output bit room_drop, output bit headroom_drop);
      int fill;
      fill          = ring_words[port] + 4 + (carried + 3) / 4;
      kept          = 1;
      room_drop     = 0;
      headroom_drop = 0;
      if (!host_held && ring_words[port] > 0
          && ((!express && fill > headroom_words - 48 && fill <= headroom_words + 48)
              || fill > RING_WORDS - 48)) begin
        fail($sformatf("stimulus: ring %0d fill %0d near a limit while the host reads", port, fill
             ));
      end
      if (fill > RING_WORDS || ring_frames[port] >= RING_FRAMES) begin
        kept      = 0;
        room_drop = 1;
      end else if (!express && fill > headroom_words) begin
        kept          = 0;
        headroom_drop = 1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Frame end from a receive driver
    // -------------------------------------------------------------------------

    virtual function void frame_end(gmii_rx_item item);
      bytes_t                 carried;
      int                     port;
      int                     length;
      bit                     crc_bad;
      bit                     er;
      bit                     runt;
      bit                     oversize;
      bit                     good;
      bit                     prp;
      logic            [15:0] seq;
      logic            [ 3:0] lan_id;
      bit                     wrong_lan;
      bit                     accept;
      bit                     sub_accept;
      bit                     kept;
      bit                     room_drop;
      bit                     headroom_drop;
      cls_outcome_t           outcome;
      dd_case_e               decision;
      host_expect             expect_item;
      logic            [47:0] source;
      longint unsigned        now_ms;

      frames_seen++;
      port = item.port;

      // bursts the port ignores, and frames cut by a reset
      if (item.bad_preamble || item.er_preamble || item.data.size() == 0) return;
      if (core_in_reset || item.t_start < core_reset_end) return;
      if (item.reset_hit) begin
        if (item.reset_byte >= 24) begin
          bump("RX_ABORT", port);
          count_search(item.data);
        end else if (item.reset_byte >= 0) begin
          fail($sformatf(
               "stimulus: receive reset at byte %0d of frame %0d", item.reset_byte, item.id));
        end
        return;
      end
      if (item.t_start < core_reset_end + reset_guard_ns
          || item.t_start < rx_reset_end[port] + reset_guard_ns) begin
        fail($sformatf(
             "stimulus: frame %0d on port %0d starts in_second %0.0f ns of a reset",
             item.id,
             port,
             reset_guard_ns
             ));
      end

      // status over the bytes the stream carries
      for (int index = 0; index < item.data.size() && index < FRAME_CARRIED; index++) begin
        carried.push_back(item.data[index]);
      end
      count_search(carried);
      length   = carried.size();
      crc_bad  = !fcs_ok(carried);
      er       = item.er_at >= 0 && item.er_at < length;
      runt     = length < 64;
      oversize = item.data.size() > FRAME_CARRIED;
      good     = !(crc_bad || er || runt || oversize);
      if (crc_bad) bump("RX_CRC_ERR", port);
      if (er) bump("RX_RX_ER", port);
      if (runt) bump("RX_RUNT", port);
      if (oversize) bump("RX_OVERSIZE", port);
      if (!good) return;
      bump("RX_GOOD", port);

      outcome = classify(carried);
      prp     = is_prp(carried, seq, lan_id);

      kept    = 0;
      if (outcome.to_host) begin
        ring_keep(port, length, outcome.express, kept, room_drop, headroom_drop);
        if (room_drop) bump("HOST_DROP_ROOM", port);
        if (headroom_drop) bump("HOST_DROP_HEADROOM", port);
      end

      accept     = 1;
      sub_accept = 1;
      wrong_lan  = 0;
      decision   = DD_BYPASS;
      if (prp) begin
        wrong_lan = lan_id != (port == 0 ? 4'hA : 4'hB);
        if (wrong_lan) bump("WRONG_LAN", -1);
        if (dd_enable) begin
          source = get48(carried, 6);
          now_ms = clock.mono_ms_at(item.t_end + dd_judge_delay_ns);
          decision = dd_decide(source, seq, port, kept || !outcome.to_host, 16'(now_ms), sub_accept,
                               accept);
        end
      end
      last_case[port] = decision;
      if (outcome.sub_valid && sub_accept) begin
        supervision.frame_taken(outcome.sub, carried, item.t_end, stamp_of(item), item.t_sfd);
      end
      if (!kept) return;
      if (!accept) begin
        bump("DD_DISCARD", port);
        merge_duplicate(item, seq);
        return;
      end
      bump(prp ? "HOST_PRP" : "HOST_NON_PRP", port);

      expect_item = new();
      expect_item.id = next_expect++;
      expect_item.t_end = item.t_end;
      expect_item.port = port;
      expect_item.prp = prp;
      expect_item.item = item;
      expect_item.what =
          $sformatf("port %s frame %0d %s", port == 0 ? "A" : "B", item.id, item.tag);
      expect_item.stamp_ns = stamp_of(item);
      expect_item.offset_ns = clock.offset_at(item.t_sfd, expect_item.offset_alt_ns);
      expect_item.data = strip(carried, prp ? 10 : 4);
      expect_item.header[0] = {
        4'h0,
        outcome.hit,
        wrong_lan,
        prp ? lan_id : 4'h0,
        outcome.tclass,
        outcome.express,
        prp,
        port[0],
        16'(expect_item.data.size())
      };
      expect_item.header[1] = {10'h0, outcome.hit ? 6'(outcome.entry) : 6'd0, prp ? seq : 16'h0};
      expect_item.header[2] = '0;
      expect_item.header[3] = '0;
      expected.push_back(expect_item);
      ring_words[port] += 4 + (expect_item.data.size() + 3) / 4;
      ring_frames[port]++;
    endfunction

    // Stamps are compared as offsets from the PTP offset, which keeps large
    // second counts out of the floating-point numbers.
    function real stamp_of(gmii_rx_item item);
      return clock.mono_at(item.t_sfd) - real'(phy_delay_ns[item.port]);
    endfunction

    // A discarded copy whose accepted twin ended in_second the ambiguity window
    // may be the one the block accepted, so either copy may arrive.
    function void merge_duplicate(gmii_rx_item item, logic [15:0] seq);
      logic [3:0] lan_id;
      for (int index = expected.size() - 1; index >= 0; index--) begin
        host_expect twin;
        twin = expected[index];
        if (item.t_end - twin.t_end > ambiguity_ns) break;
        if (twin.either_port || twin.port == item.port || !twin.prp) continue;
        if (get48(twin.item.data, 6) != get48(item.data, 6)) continue;
        if (twin.header[1][15:0] != seq) continue;
        lan_id                      = item.data[item.data.size()-8][7:4];
        twin.either_port            = 1;
        twin.other_item             = item;
        twin.other_stamp_ns         = stamp_of(item);
        twin.other_offset_ns        = clock.offset_at(item.t_sfd, twin.other_offset_alt_ns);
        twin.other_header           = twin.header;
        twin.other_header[0][16]    = item.port[0];
        twin.other_header[0][25:22] = lan_id;
        twin.other_header[0][26]    = lan_id != (item.port == 0 ? 4'hA : 4'hB);
        break;
      end
    endfunction

    // the block took the other copy of an ambiguous pair
    function void swap_pair(host_expect item);
      int taken;
      int refused;
      taken   = item.other_item.port;
      refused = item.port;
      bump("HOST_PRP", refused, -1);
      bump("DD_DISCARD", refused);
      bump("HOST_PRP", taken);
      bump("DD_DISCARD", taken, -1);
      swaps++;
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard of the host receive stream
  // ===========================================================================

  class host_scoreboard extends host_listener;
    rx_model model;
    int      matched;
    int      cut;
    int      beat_port;
    real     stamp_tolerance_ns;
    real     worst_stamp_error_ns;
    real     stamp_error_sum_ns;
    int      stamps_checked;
    int      prp_delivered[logic [63:0]];  // host copies of each source MAC and sequence

    function new(rx_model model);
      this.model              = model;
      this.stamp_tolerance_ns = 4.0;
    endfunction

    function bytes_t packet_bytes(host_packet packet, int first_word);
      bytes_t data;
      for (int word = first_word; word < packet.words.size(); word++) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (word < packet.words.size() - 1 || packet.last_keep[lane]) begin
            data.push_back(packet.words[word][8*lane+:8]);
          end
        end
      end
      return data;
    endfunction

    // header stamp minus a PTP offset
    function real header_stamp(logic [31:0] header[4], longint offset_ns);
      longint value;
      value = longint'(header[3]) * 64'd1_000_000_000 + longint'(header[2][29:0]);
      return real'(value - offset_ns);
    endfunction

    // every transferred beat releases one word of its ring
    virtual function void host_beat(logic [31:0] data, bit first, bit last);
      if (first) beat_port = data[16];
      model.ring_words[beat_port]--;
      if (last) model.ring_frames[beat_port]--;
    endfunction

    virtual function void host_frame(host_packet packet);
      logic       [31:0] header     [4];
      bytes_t            data;
      int                chosen;
      bit                as_other;
      realtime           horizon;
      host_expect        item;
      logic       [31:0] want       [4];
      real               want_stamp;
      real               error_ns;
      logic       [ 3:0] want_keep;

      if (packet.words.size() < 4) begin
        fail($sformatf("host packet of %0d words, shorter than its header", packet.words.size()));
        return;
      end
      for (int index = 0; index < 4; index++) header[index] = packet.words[index];
      data = packet_bytes(packet, 4);
      check(header[0][15:0] == data.size(), $sformatf(
            "host header length %0d, packet has %0d bytes", header[0][15:0], data.size()));
      case (header[0][1:0])
        2'd1:    want_keep = 4'h1;
        2'd2:    want_keep = 4'h3;
        2'd3:    want_keep = 4'h7;
        default: want_keep = 4'hF;
      endcase
      check(packet.last_keep == want_keep, $sformatf(
            "host packet last tkeep %x for length %0d", packet.last_keep, header[0][15:0]));

      // oldest expectation first; frames that ended in_second the ambiguity
      // window of the oldest may come in either order
      chosen   = -1;
      as_other = 0;
      if (model.expected.size() > 0) begin
        horizon = model.expected[0].t_end + model.ambiguity_ns;
        foreach (model.expected[index]) begin
          host_expect candidate;
          candidate = model.expected[index];
          if (candidate.t_end > horizon) break;
          if (candidate.header[1][15:0] != header[1][15:0]) continue;
          if (!same_bytes(candidate.data, data)) continue;
          if (candidate.port == header[0][16]) begin
            chosen = index;
            break;
          end
          if (candidate.either_port) begin
            chosen   = index;
            as_other = 1;
            break;
          end
        end
      end
      if (chosen < 0) begin
        fail($sformatf(
             "unexpected host frame: header %08x %08x, %0d bytes %s",
             header[0],
             header[1],
             data.size(),
             hex_of(
                 data, 32
             )
             ));
        if (model.expected.size() > 0) begin
          item = model.expected[0];
          $display("  oldest expected: %s, header %08x %08x, %0d bytes %s", item.what,
                   item.header[0], item.header[1], item.data.size(), hex_of(item.data, 32));
        end else begin
          $display("  nothing was expected");
        end
        return;
      end

      item = model.expected[chosen];
      model.expected.delete(chosen);
      matched++;
      if (header[0][17]) begin
        logic [63:0] key;
        key = {get48(data, 6), header[1][15:0]};
        if (prp_delivered.exists(key)) prp_delivered[key]++;
        else prp_delivered[key] = 1;
      end
      if (as_other) model.swap_pair(item);
      want       = as_other ? item.other_header : item.header;
      want_stamp = as_other ? item.other_stamp_ns : item.stamp_ns;
      check(header[0] == want[0], $sformatf(
            "%s: header word 0 %08x, expected %08x", item.what, header[0], want[0]));
      check(header[1] == want[1], $sformatf(
            "%s: header word 1 %08x, expected %08x", item.what, header[1], want[1]));
      check(header[2][31:30] == 2'b00, $sformatf("%s: header word 2 bits [31:30] set", item.what));
      check(header[2][29:0] < 30'd1_000_000_000, $sformatf(
            "%s: stamp nanoseconds %0d out of range", item.what, header[2][29:0]));
      error_ns = header_stamp(header, as_other ? item.other_offset_ns : item.offset_ns) - want_stamp;
      begin
        real alternative;
        alternative = header_stamp(header, as_other ? item.other_offset_alt_ns : item.offset_alt_ns)
            - want_stamp;
        if ((alternative < 0 ? -alternative : alternative) < (error_ns < 0 ? -error_ns : error_ns))
          error_ns = alternative;
      end
      stamps_checked++;
      stamp_error_sum_ns += error_ns;
      if ((error_ns < 0 ? -error_ns : error_ns) > worst_stamp_error_ns) begin
        worst_stamp_error_ns = error_ns < 0 ? -error_ns : error_ns;
      end
      check(error_ns <= stamp_tolerance_ns && error_ns >= -stamp_tolerance_ns, $sformatf(
            "%s: ingress stamp off by %0.3f ns", item.what, error_ns));
    endfunction

    virtual function void host_cut(host_packet packet);
      cut++;
    endfunction

    function int pending();
      return model.expected.size();
    endfunction

    function void report_pending();
      foreach (model.expected[index]) begin
        host_expect item;
        item = model.expected[index];
        fail($sformatf(
             "expected host frame never arrived: %s, header %08x %08x, %0d bytes",
             item.what,
             item.header[0],
             item.header[1],
             item.data.size()
             ));
        if (index >= 9) break;
      end
    endfunction
  endclass

  // ===========================================================================
  // Transmit-path model
  // ===========================================================================

  class pub_model;
    bytes_t                template_bytes;
    int                    length;
    int                    off_stnum;
    int                    off_sqnum;
    int                    off_tal;
    int                    off_t;
    logic            [1:0] lans;
    longint unsigned       t_min;
    longint unsigned       t_max;
    int                    tal_mult;
    int                    trip_input;
    bit                    bound;
    bit                    enabled;

    // state of the current event
    int unsigned           stnum;
    realtime               t_event;  // trip edge at the pin
    real                   mono_event;  // monotonic time of that moment
    longint                offset_event;  // PTP offset at that moment
    bit                    timed;  // copy 0 has an exact event time
    bit                    t_known;  // the T field comes from that event
    int unsigned           next_sq                                       [2];
    int                    copy_index                                    [2];
    realtime               t_sfd0                                        [2];

    // a second template that a frame may be built from while a rewrite runs
    bytes_t                alt_template;
    int                    alt_frames;

    // previous state, still allowed on a frame whose TX_EN rose before its cancel
    int unsigned           prev_stnum;
    int unsigned           prev_next_sq                                  [2];
    int                    prev_copy_index                               [2];
    realtime               prev_until;

    // a LAN back from an outage may skip the copies it missed
    bit                    resync                                        [2];

    function longint unsigned interval(int copy_index);
      longint unsigned value;
      value = t_min;
      for (int step = 0; step < copy_index; step++) begin
        if (value >= t_max) break;
        value = value << 1;
      end
      return (value > t_max) ? t_max : value;
    endfunction

    // time from copy 0 to copy j, in nanoseconds of monotonic time
    function longint unsigned offset_of(int copy_index);
      longint unsigned total;
      total = 0;
      for (int step = 0; step < copy_index; step++) total += interval(step);
      return total;
    endfunction
  endclass

  class host_tx_expect;
    int            id;
    bytes_t        data;
    logic   [11:0] user;
    int            seq;  // -1 before the first RCT number is known
    bit            on_lan                                          [2];
  endclass

  class tx_pub_sent;
    int          pub;
    int          port;
    int unsigned stnum;
    int unsigned sqnum;
    int          copy;
    bit          old_state;
    bit          alt;
    realtime     t_en;
    realtime     t_sfd;
    realtime     t_end;
  endclass

  class tx_model extends tx_listener;
    time_model           clock;
    pub_model            pubs              [64];
    host_tx_expect       host_queue_a      [ $];
    host_tx_expect       host_queue_b      [ $];
    int                  seq_of[string];
    realtime             stamp_time_a      [ $];
    realtime             stamp_time_b      [ $];
    logic          [7:0] stamp_tag_a       [ $];
    logic          [7:0] stamp_tag_b       [ $];
    int                  utc_offset;
    int                  quality;
    int                  phy_delay_ns      [ 2];

    // measurements
    real                 worst_trip_ns;
    real                 worst_copy_ns;
    int                  copies_checked;
    int                  first_copies;
    int                  max_copy_index;
    int                  frames            [ 2];
    int                  sfds              [ 2];  // SFDs launched, as TX_FRAMES
    int                  fragments         [ 2];  // bursts without an SFD, as FRAGMENTS
    int                  pub_frames        [ 2];
    int                  host_frames_seen  [ 2];
    bit                  fragments_allowed;
    real                 trip_limit_ns;
    real                 copy_limit_ns;

    // publication frames as sent, and sequence numbers that must not repeat
    bit                  log_pub;
    tx_pub_sent          pub_log           [ $];
    bit                  unique_seq;
    string               seq_user[int];
    int                  last_host_seq     [ 2];

    // a host frame that a LAN may send or drop, as the specification leaves open
    host_tx_expect       optional_host     [ 2];
    int                  optional_sent     [ 2];

    function new(time_model clock);
      this.clock     = clock;
      trip_limit_ns  = 400.0;
      copy_limit_ns  = 16.0;
      max_copy_index = 20;
      for (int index = 0; index < 64; index++) pubs[index] = new();
      last_host_seq = '{-1, -1};
    endfunction

    function real mono_to_sim(real mono_ns);
      return mono_ns * CORE_PERIOD_NS / clock.ns_per_cycle;
    endfunction

    // a trip edge at the pin starts a new state of every enabled publication
    // bound to that input
    function void trip_edge(int trip_input, realtime when);
      foreach (pubs[index]) begin
        if (pubs[index].enabled && pubs[index].bound && pubs[index].trip_input == trip_input) begin
          new_state(index, when);
        end
      end
    endfunction

    // The cancel of the old state follows the pin within five core cycles;
    // a frame whose TX_EN rose before that may still carry the old state.
    function void new_state(int pub, realtime when, real cancel_after_ns = 10.0);
      pub_model state;
      state                 = pubs[pub];
      state.prev_stnum      = state.stnum;
      state.prev_next_sq    = state.next_sq;
      state.prev_copy_index = state.copy_index;
      state.prev_until      = when + cancel_after_ns;
      state.stnum           = (state.stnum == 32'hFFFF_FFFF) ? 1 : state.stnum + 1;
      state.t_event         = when;
      state.mono_event      = clock.mono_at(when);
      state.offset_event    = clock.ptp_offset_ns;
      state.timed           = 1;
      state.t_known         = 1;
      state.next_sq         = '{0, 0};
      state.copy_index      = '{0, 0};
    endfunction

    // a resume restarts the schedule of a preset state; its event time is a
    // register write, so copy 0 is not timed, and its T field is not known
    function void resume(int pub, logic [31:0] stnum, logic [31:0] sqnum);
      pub_model state;
      state            = pubs[pub];
      state.stnum      = stnum;
      state.timed      = 0;
      state.t_known    = 0;
      state.next_sq    = '{sqnum, sqnum};
      state.copy_index = '{0, 0};
    endfunction

    // the enabled publication whose template starts like the frame, through
    // the APPID
    function int find_pub(bytes_t data);
      int offset;
      offset = (get16(data, 12) == 16'h8100) ? 16 : 12;
      if (get16(data, offset) != 16'h88B8) return -1;
      foreach (pubs[index]) begin
        bit same;
        if (!pubs[index].enabled || pubs[index].template_bytes.size() < offset + 4) continue;
        same = 1;
        for (int position = 0; position < offset + 4; position++) begin
          if (data[position] !== pubs[index].template_bytes[position]) same = 0;
        end
        if (same) return index;
      end
      return -1;
    endfunction

    function logic [31:0] get32(bytes_t data, int offset);
      return {get16(data, offset), get16(data, offset + 2)};
    endfunction

    // pad and RCT of a frame as sent, checked against the rules of the
    // frame format; returns the sequence number, or -1 without an RCT
    function int check_trailer(gmii_tx_frame frame, int payload, bit with_rct, string what);
      int         size;
      int         lsdu;
      logic [3:0] lan_id;
      size = frame.data.size();
      if (!with_rct) begin
        check(size == ((payload < 60) ? 60 : payload), $sformatf(
              "%s: %0d bytes sent, expected %0d", what, size, payload));
        for (int index = payload; index < size; index++) begin
          check(frame.data[index] == 0, $sformatf("%s: pad byte %0d not zero", what, index));
        end
        return -1;
      end
      check(size == ((payload < 60) ? 60 : payload) + 6, $sformatf(
            "%s: %0d bytes sent, expected %0d", what, size, ((payload < 60) ? 60 : payload) + 6));
      if (size < 20) return -1;
      for (int index = payload; index < size - 6; index++) begin
        check(frame.data[index] == 0, $sformatf("%s: pad byte %0d not zero", what, index));
      end
      lan_id = frame.data[size-4][7:4];
      lsdu   = {frame.data[size-4][3:0], frame.data[size-3]};
      check(lan_id == (frame.port == 0 ? 4'hA : 4'hB), $sformatf(
            "%s: LanId %x on LAN %0d", what, lan_id, frame.port));
      check(lsdu == lsdu_size(frame.data), $sformatf(
            "%s: LSDUsize %0d, expected %0d", what, lsdu, lsdu_size(frame.data)));
      check(get16(frame.data, size - 2) == 16'h88FB, $sformatf("%s: RCT suffix missing", what));
      return get16(frame.data, size - 6);
    endfunction

    // both LANs carry one sequence number for one frame
    function void check_shared_seq(string key, int seq, string what);
      if (seq < 0) return;
      if (unique_seq) begin
        if (seq_user.exists(seq) && seq_user[seq] != key) begin
          fail($sformatf("%s: sequence %0d already used by %s", what, seq, seq_user[seq]));
        end
        seq_user[seq] = key;
      end
      if (seq_of.exists(key)) begin
        check(seq_of[key] == seq, $sformatf(
              "%s: sequence %0d, the other LAN sent %0d", what, seq, seq_of[key]));
        seq_of.delete(key);
      end else begin
        seq_of[key] = seq;
      end
    endfunction

    // A reset cuts the frame on the wire: the next burst of the LAN may end
    // early and without a good FCS, once, and the frame it carried is gone.
    bit cut_allowed[2];
    int cuts       [2];

    function void allow_cut(int port);
      cut_allowed[port] = 1;
    endfunction

    // a core reset empties the queues and clears counters and the sequence
    function void core_reset();
      host_queue_a.delete();
      host_queue_b.delete();
      seq_of.delete();
      seq_user.delete();
      last_host_seq = '{-1, -1};
      frames        = '{0, 0};
      sfds          = '{0, 0};
      fragments     = '{0, 0};
      pub_frames    = '{0, 0};
      foreach (pubs[index]) pubs[index] = new();
    endfunction

    // TX_FRAMES counts a frame once its SFD is launched, cut or not
    virtual function void tx_sfd(gmii_tx_frame frame);
      sfds[frame.port]++;
    endfunction

    virtual function void tx_frame(gmii_tx_frame frame);
      int pub;
      frames[frame.port]++;
      if (cut_allowed[frame.port] && (frame.fragment || !frame.fcs_good)) begin
        cut_allowed[frame.port] = 0;
        cuts[frame.port]++;
        if (frame.fragment && frame.t_sfd == 0.0) fragments[frame.port]++;
        if (frame.port == 0 && host_queue_a.size() > 0) void'(host_queue_a.pop_front());
        if (frame.port == 1 && host_queue_b.size() > 0) void'(host_queue_b.pop_front());
        return;
      end
      if (frame.fragment) begin
        check(frame.t_sfd == 0.0, $sformatf(
              "LAN %0d: frame cut %0d bytes after its SFD", frame.port, frame.raw.size()));
        fragments[frame.port]++;
        check(fragments_allowed && frame.preamble == 7, $sformatf(
              "LAN %0d: fragment of %0d preamble bytes", frame.port, frame.preamble));
        return;
      end
      check(frame.preamble == 7, $sformatf(
            "LAN %0d: preamble of %0d bytes", frame.port, frame.preamble));
      check(frame.fcs_good, $sformatf("LAN %0d: bad FCS on a sent frame", frame.port));
      check(!frame.tx_er_seen, $sformatf("LAN %0d: TX_ER during a frame", frame.port));
      pub = find_pub(frame.data);
      if (pub >= 0) check_pub_frame(pub, frame);
      else check_host_frame(frame);
    endfunction

    function void check_pub_frame(int pub, gmii_tx_frame frame);
      pub_model               state;
      string                  what;
      int                     port;
      int unsigned            sq;
      int                     copy;
      logic            [31:0] tal;
      logic            [31:0] want_tal;
      longint unsigned        step;
      real                    error_ns;
      real                    ideal;
      int                     seq;
      logic            [63:0] t_field;
      real                    ptp_event;
      real                    second;
      real                    in_second;
      longint                 seconds;
      longint                 low;
      longint                 high;

      tx_pub_sent             entry;
      bit                     old_state;
      bit                     from_alt;
      int                     mismatch;

      state = pubs[pub];
      port  = frame.port;
      pub_frames[port]++;
      sq = get32(frame.data, state.off_sqnum);
      what = $sformatf("LAN %s publication %0d stNum %0d sqNum %0d", port == 0 ? "A" : "B", pub,
                       state.stnum, sq);
      check(state.lans[port], $sformatf("%s: LAN not in the mask", what));

      // a frame launched before the cancel of the old state may carry it
      old_state = get32(frame.data, state.off_stnum) != state.stnum && state.prev_stnum != 0 &&
          get32(frame.data, state.off_stnum) == state.prev_stnum && frame.t_en < state.prev_until;
      if (old_state) begin
        what = $sformatf(
            "LAN %s publication %0d old stNum %0d sqNum %0d",
            port == 0 ? "A" : "B",
            pub,
            state.prev_stnum,
            sq
        );
        check(sq == state.prev_next_sq[port], $sformatf(
              "%s: sqNum %0d expected", what, state.prev_next_sq[port]));
        state.prev_next_sq[port] = (sq == 32'hFFFF_FFFF) ? 1 : sq + 1;
        copy                     = state.prev_copy_index[port];
        state.prev_copy_index[port]++;
      end else begin
        check(get32(frame.data, state.off_stnum) == state.stnum, $sformatf(
              "%s: stNum %0d sent", what, get32(frame.data, state.off_stnum)));
        if (state.resync[port] && sq >= state.next_sq[port]) begin
          state.copy_index[port] += sq - state.next_sq[port];
          state.next_sq[port] = sq;
        end
        state.resync[port] = 0;
        check(sq == state.next_sq[port], $sformatf(
              "%s: sqNum %0d expected", what, state.next_sq[port]));
        state.next_sq[port] = (sq == 32'hFFFF_FFFF) ? 1 : sq + 1;
        copy                = state.copy_index[port];
        state.copy_index[port]++;
      end

      // template bytes outside the patched fields, from one template whole
      mismatch = first_difference(state.template_bytes, state, frame);
      from_alt = 0;
      if (mismatch >= 0 && state.alt_template.size() > 0) begin
        if (first_difference(state.alt_template, state, frame) < 0) begin
          from_alt = 1;
          mismatch = -1;
          state.alt_frames++;
        end
      end
      if (mismatch >= 0) begin
        fail($sformatf(
             "%s: byte %0d is %02x, template %02x",
             what,
             mismatch,
             frame.data[mismatch],
             state.template_bytes[mismatch]
             ));
      end

      if (log_pub) begin
        entry           = new();
        entry.pub       = pub;
        entry.port      = port;
        entry.stnum     = old_state ? state.prev_stnum : state.stnum;
        entry.sqnum     = sq;
        entry.copy      = copy;
        entry.old_state = old_state;
        entry.alt       = from_alt;
        entry.t_en      = frame.t_en;
        entry.t_sfd     = frame.t_sfd;
        entry.t_end     = frame.t_end;
        pub_log.push_back(entry);
      end
      if (old_state) begin
        step     = state.interval(copy);
        want_tal = 32'((longint'(state.tal_mult) * step + 999_999) / 1_000_000);
        tal      = get32(frame.data, state.off_tal);
        check(tal == want_tal, $sformatf("%s: TAL %0d, expected %0d", what, tal, want_tal));
        seq = check_trailer(frame, state.length, 1, what);
        check_shared_seq($sformatf("pub %0d st %0d sq %0d", pub, state.prev_stnum, sq), seq, what);
        return;
      end

      // TAL of this copy from its interval to the next
      step     = state.interval(copy);
      want_tal = 32'((longint'(state.tal_mult) * step + 999_999) / 1_000_000);
      tal      = get32(frame.data, state.off_tal);
      check(tal == want_tal, $sformatf("%s: TAL %0d, expected %0d", what, tal, want_tal));

      // T field: PTP time of the event, taken a few cycles after the pin
      t_field = {get32(frame.data, state.off_t), get32(frame.data, state.off_t + 4)};
      if (state.t_known) begin
        ptp_event = state.mono_event + real'(state.offset_event % 64'd1_000_000_000);
        second    = $floor(ptp_event / 1.0e9);
        in_second = ptp_event - 1.0e9 * second;
        seconds   = state.offset_event / 64'd1_000_000_000 + longint'(second);
        low       = longint'($floor(in_second * 16777216.0 / 1.0e9));
        high      = longint'($floor((in_second + 40.0) * 16777216.0 / 1.0e9));
        check(t_field[63:32] == 32'(seconds + utc_offset), $sformatf(
              "%s: T seconds %0d, expected %0d", what, t_field[63:32], seconds + utc_offset));
        check(t_field[31:8] >= low && t_field[31:8] <= high, $sformatf(
              "%s: T fraction %0d outside %0d to %0d", what, t_field[31:8], low, high));
      end
      check(t_field[7:0] == 8'(quality), $sformatf("%s: T quality %02x", what, t_field[7:0]));

      seq = check_trailer(frame, state.length, 1, what);
      check_shared_seq($sformatf("pub %0d st %0d sq %0d", pub, state.stnum, sq), seq, what);

      // timing against the pin and against copy 0
      if (copy == 0) begin
        state.t_sfd0[port] = frame.t_sfd;
        if (state.timed) begin
          error_ns = frame.t_sfd - state.t_event;
          first_copies++;
          if (error_ns > worst_trip_ns) worst_trip_ns = error_ns;
          check(error_ns <= trip_limit_ns, $sformatf(
                "%s: first SFD %0.1f ns after the event", what, error_ns));
        end
      end else if (copy <= max_copy_index) begin
        ideal    = clock.sim_at(clock.mono_at(state.t_sfd0[port]) + real'(state.offset_of(copy)));
        error_ns = frame.t_sfd - ideal;
        copies_checked++;
        if ((error_ns < 0 ? -error_ns : error_ns) > worst_copy_ns) begin
          worst_copy_ns = error_ns < 0 ? -error_ns : error_ns;
        end
        check(error_ns <= copy_limit_ns && error_ns >= -copy_limit_ns, $sformatf(
              "%s: SFD %0.1f ns from its ideal time", what, error_ns));
      end
    endfunction

    // first byte outside the patched fields that differs from a template, or -1
    function int first_difference(bytes_t template_bytes, pub_model state, gmii_tx_frame frame);
      for (int index = 0; index < state.length && index < frame.data.size(); index++) begin
        bit patched;
        patched = (index >= state.off_stnum && index < state.off_stnum + 4)
            || (index >= state.off_sqnum && index < state.off_sqnum + 4)
            || (index >= state.off_tal && index < state.off_tal + 4)
            || (index >= state.off_t && index < state.off_t + 8);
        if (!patched && frame.data[index] !== template_bytes[index]) return index;
      end
      return -1;
    endfunction

    function void check_host_frame(gmii_tx_frame frame);
      host_tx_expect item;
      string         what;
      int            seq;
      host_frames_seen[frame.port]++;
      if (optional_host[frame.port] != null
          && frame.data.size() >= optional_host[frame.port].data.size()
          && same_bytes(
              strip(
                  frame.data, frame.data.size() - optional_host[frame.port].data.size()
              ),
              optional_host[frame.port].data
          )) begin
        item = optional_host[frame.port];
        optional_host[frame.port] = null;
        optional_sent[frame.port]++;
        seq = check_trailer(frame, item.data.size(), !item.user[2], "optional host frame");
        check_shared_seq($sformatf("host %0d", item.id), seq, "optional host frame");
        return;
      end
      if ((frame.port == 0 ? host_queue_a.size() : host_queue_b.size()) == 0) begin
        fail($sformatf("LAN %0d: unexpected frame %s", frame.port, hex_of(frame.data, 32)));
        return;
      end
      item = (frame.port == 0) ? host_queue_a.pop_front() : host_queue_b.pop_front();
      what = $sformatf("LAN %s host frame of %0d bytes", frame.port == 0 ? "A" : "B",
                       item.data.size());
      for (int index = 0; index < item.data.size(); index++) begin
        if (index >= frame.data.size() || frame.data[index] !== item.data[index]) begin
          fail($sformatf("%s: byte %0d differs: %s", what, index, hex_of(frame.data, 32)));
          break;
        end
      end
      seq = check_trailer(frame, item.data.size(), !item.user[2], what);
      if (unique_seq && seq >= 0) begin
        if (last_host_seq[frame.port] >= 0) begin
          int step;
          step = (seq - last_host_seq[frame.port] + 65536) % 65536;
          check(step > 0 && step < 32768, $sformatf(
                "%s: sequence %0d after %0d of the previous host frame",
                what,
                seq,
                last_host_seq[frame.port]
                ));
        end
        last_host_seq[frame.port] = seq;
      end
      if (item.seq >= 0) begin
        check(seq == item.seq, $sformatf("%s: sequence %0d, expected %0d", what, seq, item.seq));
      end
      check_shared_seq($sformatf("host %0d", item.id), seq, what);
      if (item.user[3]) begin
        if (frame.port == 0) begin
          stamp_time_a.push_back(frame.t_sfd);
          stamp_tag_a.push_back(item.user[11:4]);
        end else begin
          stamp_time_b.push_back(frame.t_sfd);
          stamp_tag_b.push_back(item.user[11:4]);
        end
      end
    endfunction

    function int pending_host();
      return host_queue_a.size() + host_queue_b.size();
    endfunction
  endclass


endpackage
