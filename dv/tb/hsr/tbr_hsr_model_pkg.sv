// =============================================================================
// tbr_hsr_model_pkg.sv : reference model and scoreboards of the HSR node
// =============================================================================

package tbr_hsr_model_pkg;

  import tbr_tb_pkg::*;

  timeunit 1ns; timeprecision 1fs;

  // ===========================================================================
  // Numbers of the specification
  // ===========================================================================

  localparam real         CORE_PERIOD_NS   = 1.739130;
  localparam real         BYTE_NS          = 8.0;
  localparam logic [15:0] HSR_TYPE         = 16'h892F;
  localparam logic [15:0] VLAN_TPID        = 16'h8100;
  localparam int          PORT_A           = 0;
  localparam int          PORT_B           = 1;
  localparam int          FRAME_MAX        = 1536;  // bytes DA through FCS
  localparam int          FWD_ADMIT_FILL   = 1663;  // words at most for an admission
  localparam int          HOST_FRAME_MIN   = 14;
  localparam int          HOST_FRAME_MAX   = 1518;
  localparam int          HOST_UNSENT_MAX  = 32;
  localparam int          WINDOW           = 64;
  localparam int          RING_WORDS       = 4096;
  localparam int          RING_FRAMES      = 256;
  localparam int          QUIET_MS         = 100;
  localparam int          TRIAL_LIFE_MS    = 20;
  localparam int          FORGET_MS        = 400;
  localparam int          HEADROOM_WORDS   = 3200;
  localparam real         FWD_BOUND_NS     = 500.0;
  localparam real         LOCAL_BOUND_NS   = 500.0;
  localparam real         STAMP_BOUND_NS   = 4.0;

  // rate word of the time base after reset, in ns per core cycle
  localparam real         RATE_NOMINAL     = 1.0 + 3174540021.0 / 4294967296.0;

  // kinds of transmitted frames
  typedef enum int {
    KIND_FWD,
    KIND_EXP,
    KIND_NRM
  } tx_kind_e;

  function automatic string port_name(int port);
    return port == PORT_A ? "A" : "B";
  endfunction

  // ===========================================================================
  // Time base
  // ===========================================================================

  // Monotonic and PTP time of the node (no step or set in these tests): zero
  // in reset, k - 3 rate steps after the k-th core edge with the reset
  // released. A rate change starts a new segment.
  //   mono_at(t)          time of the node at simulation time t, in ns
  //   ms_at(t)            table time of duplicate discard
  //   rate_change(t, r)   rate r ns per cycle from the edge t on
  //   sim_span(ns)        simulation time for a span of node time
  class hsr_clock;
    realtime epoch;
    real     rate;
    realtime segment_start[$];
    real     segment_mono [$];
    real     segment_rate [$];

    function new();
      restart();
    endfunction

    function void restart();
      rate = RATE_NOMINAL;
      segment_start.delete();
      segment_mono.delete();
      segment_rate.delete();
    endfunction

    function real mono_at(realtime when);
      real cycles;
      for (int index = segment_start.size() - 1; index >= 0; index--) begin
        if (when >= segment_start[index]) begin
          return segment_mono[index]
              + (when - segment_start[index]) / CORE_PERIOD_NS * segment_rate[index];
        end
      end
      cycles = (when - epoch) / CORE_PERIOD_NS;
      if (cycles < 0.0) cycles = 0.0;
      return cycles * RATE_NOMINAL;
    endfunction

    // table time of duplicate discard: milliseconds ticked since the reset
    function longint unsigned ms_at(realtime when);
      return longint'($floor(mono_at(when) / 1.0e6));
    endfunction

    // the rate is in force from the core edge 'when' on
    function void rate_change(realtime when, real new_rate);
      segment_mono.push_back(mono_at(when));
      segment_start.push_back(when);
      segment_rate.push_back(new_rate);
      rate = new_rate;
    endfunction

    // simulation time that corresponds to a span of monotonic time now
    function real sim_span(real mono_ns);
      return mono_ns / rate * CORE_PERIOD_NS;
    endfunction
  endclass

  // ===========================================================================
  // Settings mirrored from the registers
  // ===========================================================================

  // register settings as the testbench wrote them
  //   own_mac, net_id, mcast_filter, fwd_enable, port_enable[p]
  //   forget_ms, headroom_words, rx_phy_delay[p], tx_phy_delay[p]
  class hsr_settings;
    logic [47:0] own_mac;
    logic [ 2:0] net_id;
    logic [63:0] mcast_filter;
    bit          fwd_enable;
    bit          port_enable   [2];
    int          forget_ms;
    int          headroom_words;
    int          rx_phy_delay  [2];
    int          tx_phy_delay  [2];

    function new();
      reset();
    endfunction

    function void reset();
      own_mac        = '0;
      net_id         = '0;
      mcast_filter   = '0;
      fwd_enable     = 1;
      port_enable    = '{1, 1};
      forget_ms      = FORGET_MS;
      headroom_words = HEADROOM_WORDS;
      rx_phy_delay   = '{0, 0};
      tx_phy_delay   = '{0, 0};
    endfunction
  endclass

  // ===========================================================================
  // Frame view: tag, address class and LSDU check of received bytes
  // ===========================================================================

  // index of the multicast filter: bits [5:0] of the FCS over the six bytes
  function automatic int mcast_index(logic [47:0] destination);
    bytes_t mac;
    logic [31:0] fcs;
    for (int index = 0; index < 6; index++) mac.push_back(destination[47-8*index-:8]);
    fcs = crc32(mac);
    return int'(fcs[5:0]);
  endfunction

  // one received frame as the parser reads it
  //   has_tag, vlan, dst, src, path, lsdu, seq, lsdu_err, group, broadcast
  //   taken(s), own_src(s), own_dst(s)   address class against the settings
  //   host_bytes()                       the bytes the host gets
  class hsr_view;
    bytes_t      data;      // bytes the stream carried, DA through FCS
    int          length;
    logic [47:0] dst;
    logic [47:0] src;
    bit          vlan;
    bit          has_tag;
    bit          group;
    bit          broadcast;
    logic [ 3:0] path;
    logic [11:0] lsdu;
    logic [15:0] seq;
    bit          lsdu_err;
    int          key_at;    // first byte after the tag EtherType

    function new(bytes_t carried);
      data      = carried;
      length    = carried.size();
      dst       = get48(carried, 0);
      src       = get48(carried, 6);
      vlan      = get16(carried, 12) == VLAN_TPID;
      has_tag    = get16(carried, vlan ? 16 : 12) == HSR_TYPE;
      group     = dst[40];
      broadcast = dst == 48'hFFFF_FFFF_FFFF;
      key_at    = vlan ? 18 : 14;
      path      = byte_at(key_at)[7:4];
      lsdu      = {byte_at(key_at)[3:0], byte_at(key_at + 1)};
      seq       = {byte_at(key_at + 2), byte_at(key_at + 3)};
      lsdu_err  = has_tag && (int'(lsdu) + 18 + (vlan ? 4 : 0) != length);
    endfunction

    function logic [7:0] byte_at(int offset);
      return offset < data.size() ? data[offset] : 8'h00;
    endfunction

    // destination taken for the host: own unicast, broadcast, filtered group
    function bit taken(hsr_settings settings);
      if (!group && dst == settings.own_mac) return 1;
      if (broadcast) return 1;
      return group && settings.mcast_filter[mcast_index(dst)];
    endfunction

    function bit own_src(hsr_settings settings);
      return src == settings.own_mac;
    endfunction

    function bit own_dst(hsr_settings settings);
      return !group && dst == settings.own_mac;
    endfunction

    // frame bytes for the host: tag and FCS removed
    function bytes_t host_bytes();
      bytes_t result;
      int     tag_at;
      tag_at = vlan ? 16 : 12;
      for (int index = 0; index < length - 4; index++) begin
        if (has_tag && index >= tag_at && index < tag_at + 6) continue;
        result.push_back(data[index]);
      end
      return result;
    endfunction
  endclass

  // ===========================================================================
  // Frame builders
  // ===========================================================================

  // HSR-tagged frame with FCS. The payload carries source, sequence and a
  // fill; the inner EtherType is the local experimental 0x88B5.
  function automatic bytes_t hsr_tagged_frame(logic [47:0] destination, logic [47:0] source,
                                               logic [15:0] seq, int size, bit lan_id = 0,
                                               logic [2:0] net_id = 0, bit with_vlan = 0,
                                               logic [15:0] vlan_tci = 16'h6005,
                                               logic [15:0] inner_type = 16'h88B5,
                                               int lsdu_delta = 0);
    bytes_t frame;
    int     tag_at;
    int     lsdu;
    tag_at = with_vlan ? 16 : 12;
    for (int index = 0; index < size - 4; index++) frame.push_back(8'h00);
    put48(frame, 0, destination);
    put48(frame, 6, source);
    if (with_vlan) begin
      put16(frame, 12, VLAN_TPID);
      put16(frame, 14, vlan_tci);
    end
    lsdu = size - 4 - 14 - (with_vlan ? 4 : 0) + lsdu_delta;
    put16(frame, tag_at, HSR_TYPE);
    put16(frame, tag_at + 2, {net_id, lan_id, 12'(lsdu)});
    put16(frame, tag_at + 4, seq);
    put16(frame, tag_at + 6, inner_type);
    for (int index = tag_at + 8; index < size - 4; index++) begin
      frame[index] = 8'(index * 7) ^ seq[7:0] ^ source[7:0];
    end
    if (tag_at + 12 <= size - 4) begin
      put16(frame, tag_at + 8, seq);
      put16(frame, tag_at + 10, source[15:0]);
    end
    return append_fcs(frame);
  endfunction

  // untagged frame with FCS
  function automatic bytes_t plain_frame(logic [47:0] destination, logic [47:0] source,
                                         int ordinal, int size, bit with_vlan = 0,
                                         logic [15:0] ethertype = 16'h88B5);
    bytes_t frame;
    int     type_at;
    type_at = with_vlan ? 16 : 12;
    for (int index = 0; index < size - 4; index++) frame.push_back(8'(index * 3 + ordinal));
    put48(frame, 0, destination);
    put48(frame, 6, source);
    if (with_vlan) begin
      put16(frame, 12, VLAN_TPID);
      put16(frame, 14, 16'h2007);
    end
    put16(frame, type_at, ethertype);
    if (type_at + 6 <= size - 4) put16(frame, type_at + 2, 16'(ordinal));
    return append_fcs(frame);
  endfunction

  // HSR supervision frame (IEC 62439-3 clause 5.8) with FCS
  function automatic bytes_t supervision_frame(logic [47:0] source, logic [15:0] seq,
                                               logic [15:0] sup_seq, bit lan_id = 0,
                                               logic [7:0] last_byte = 8'h00,
                                               bit with_vlan = 0);
    bytes_t frame;
    int     at;
    at = with_vlan ? 16 : 12;
    for (int index = 0; index < 60 + (with_vlan ? 4 : 0); index++) frame.push_back(8'h00);
    put48(frame, 0, {40'h01_15_4E_00_01, last_byte});
    put48(frame, 6, source);
    if (with_vlan) put16(frame, 12, VLAN_TPID);
    if (with_vlan) put16(frame, 14, 16'hE001);
    put16(frame, at, HSR_TYPE);
    put16(frame, at + 2, {3'd0, lan_id, 12'(60 - 14)});
    put16(frame, at + 4, seq);
    put16(frame, at + 6, 16'h88FB);
    put16(frame, at + 8, 16'h0001);  // path 0, version 1
    put16(frame, at + 10, sup_seq);
    frame[at+12] = 8'd23;  // TLV: HSR node
    frame[at+13] = 8'd6;
    put48(frame, at + 14, source);
    frame[at+20] = 8'd0;  // TLV: end
    frame[at+21] = 8'd0;
    return append_fcs(frame);
  endfunction

  // local frame as a port sends it: tag inserted, pad to 60, FCS appended
  function automatic bytes_t local_frame(bytes_t host_data, logic [2:0] net_id, int port,
                                         logic [15:0] seq);
    bytes_t frame;
    int     tag_at;
    bit     with_vlan;
    int     lsdu;
    with_vlan = host_data.size() >= 16 && get16(host_data, 12) == VLAN_TPID;
    tag_at    = with_vlan ? 16 : 12;
    for (int index = 0; index < tag_at && index < host_data.size(); index++) begin
      frame.push_back(host_data[index]);
    end
    for (int index = 0; index < 6; index++) frame.push_back(8'h00);
    for (int index = tag_at; index < host_data.size(); index++) frame.push_back(host_data[index]);
    while (frame.size() < 60) frame.push_back(8'h00);
    lsdu = frame.size() - 14 - (with_vlan ? 4 : 0);
    put16(frame, tag_at, HSR_TYPE);
    put16(frame, tag_at + 2, {net_id, port[0], 12'(lsdu)});
    put16(frame, tag_at + 4, seq);
    return append_fcs(frame);
  endfunction

  // ===========================================================================
  // Duplicate-discard table
  // ===========================================================================

  class hsr_node;
    bit          valid;
    logic [47:0] mac;
    logic [15:0] last;
    logic [15:0] base;
    logic [63:0] sent    [2];
    logic [63:0] host;
    bit          trial;
    logic [15:0] tbase;
    logic [63:0] tseen   [2];
    logic [63:0] thost;
    logic [15:0] tlast;

    function hsr_node copy();
      hsr_node twin;
      twin       = new();
      twin.valid = valid;
      twin.mac   = mac;
      twin.last  = last;
      twin.base  = base;
      twin.sent  = sent;
      twin.host  = host;
      twin.trial = trial;
      twin.tbase = tbase;
      twin.tseen = tseen;
      twin.thost = thost;
      twin.tlast = tlast;
      return twin;
    endfunction
  endclass

  // the node entry of a MAC as a frame-end access at 'at' left it (null: none)
  class hsr_node_state;
    realtime at;
    hsr_node node;
  endclass

  // rows of the frame-end decision
  typedef enum int {
    ROW_NONE,
    ROW_N1,
    ROW_N2,
    ROW_C1,
    ROW_C2,
    ROW_C3,
    ROW_C4,
    ROW_C5
  } dd_row_e;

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

  // Node table with the placement of two four-way banks and a stash, the
  // header rule of the forwarding verdict and the frame-end rows.
  //   header(mac, s, p, T, at, verdict, ambiguous)   header access of port p at time 'at'
  //   frame_end(mac, s, p, fwd, keep, T, at)         frame-end access of a good frame, returns deliver
  //   last_row                            row of the last frame-end decision
  //   counted("NODE_NEW"), ("TABLE_FULL"), ("OUT_OF_WINDOW")
  class hsr_dd_model;
    hsr_node bank0[256][4];
    hsr_node bank1[256][4];
    hsr_node stash[16];
    int      forget_ms;
    longint  count[string];
    dd_row_e last_row;

    // Entry of each MAC after each of its frame-end accesses, so that a
    // header access is judged on the table as the accesses before it left it.
    // The two accesses of different ports are ordered by their wire times;
    // closer than order_margin_ns the order is not known.
    hsr_node_state history[logic [47:0]][$];
    real           order_margin_ns;

    function new();
      reset();
    endfunction

    function void reset();
      for (int set = 0; set < 256; set++) begin
        for (int way = 0; way < 4; way++) begin
          bank0[set][way] = new();
          bank1[set][way] = new();
        end
      end
      foreach (stash[index]) stash[index] = new();
      forget_ms = FORGET_MS;
      count.delete();
      history.delete();
      order_margin_ns = 200.0;
    endfunction

    function void bump(string name);
      if (count.exists(name)) count[name]++;
      else count[name] = 1;
    endfunction

    function longint counted(string name);
      return count.exists(name) ? count[name] : 0;
    endfunction

    function bit live(hsr_node node, logic [15:0] now);
      logic [15:0] age;
      age = now - node.last;
      return node.valid && int'(age) <= forget_ms;
    endfunction

    function void clear_node(hsr_node node);
      node.valid = 0;
      node.sent  = '{64'h0, 64'h0};
      node.host  = 0;
      node.trial = 0;
      node.tseen = '{64'h0, 64'h0};
      node.thost = 0;
    endfunction

    function hsr_node find(logic [47:0] mac);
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

    function hsr_node allocate(logic [47:0] mac, logic [15:0] now);
      logic [7:0] set0;
      logic [7:0] set1;
      int         free0;
      int         free1;
      set0  = mac_hash(mac, 8'h07);
      set1  = mac_hash(mac, 8'h1D);
      free0 = 0;
      free1 = 0;
      for (int way = 0; way < 4; way++) begin
        if (!live(bank0[set0][way], now)) free0++;
        if (!live(bank1[set1][way], now)) free1++;
      end
      if (free0 > 0 && free0 >= free1) begin
        for (int way = 0; way < 4; way++) if (!live(bank0[set0][way], now)) return bank0[set0][way];
      end
      if (free1 > 0) begin
        for (int way = 0; way < 4; way++) if (!live(bank1[set1][way], now)) return bank1[set1][way];
      end
      foreach (stash[index]) if (!live(stash[index], now)) return stash[index];
      return null;
    endfunction

    // the sweep removes expired entries about 1 ms after they expire
    function int sweep(logic [15:0] now);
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

    // Header rule on one state of the entry: s in the main window and sent
    // on q, or behind it in the open trial and seen on p.
    function bit marked(hsr_node node, logic [15:0] seq, int p, logic [15:0] now);
      logic [15:0] d;
      logic [15:0] td;
      bit          open;
      if (node == null || !live(node, now)) return 0;
      d = node.base - seq;
      if (d <= 16'd63) return node.sent[1-p][seq%64];
      td   = node.tbase - seq;
      open = node.trial && (now - node.tlast) <= 16'(TRIAL_LIFE_MS);
      return open && td <= 16'd63 && node.tseen[p][seq%64];
    endfunction

    function void remember(logic [47:0] mac, realtime at, hsr_node node);
      hsr_node_state state;
      state      = new();
      state.at   = at;
      state.node = node == null ? null : node.copy();
      history[mac].push_back(state);
      while (history[mac].size() > 1 && history[mac][1].at < at - 100000.0) begin
        void'(history[mac].pop_front());
      end
    endfunction

    // Header access of port p made at wire time 'at' with table time 'now'.
    // Every frame-end access of the MAC up to 'at' counts, later ones not.
    // 'ambiguous' is set when an access within order_margin_ns of 'at' would
    // change the verdict.
    function void header(logic [47:0] mac, logic [15:0] seq, int p, logic [15:0] now,
                         realtime at, output bit verdict, output bit ambiguous);
      hsr_node_state states[$];
      hsr_node       earlier;
      int            last_index;
      verdict   = 0;
      ambiguous = 0;
      if (!history.exists(mac)) return;
      states     = history[mac];
      last_index = -1;
      foreach (states[index]) if (states[index].at <= at) last_index = index;
      if (last_index >= 0) verdict = marked(states[last_index].node, seq, p, now);
      foreach (states[index]) begin
        if (states[index].at < at - order_margin_ns || states[index].at > at + order_margin_ns) begin
          continue;
        end
        earlier = index > 0 ? states[index-1].node : null;
        if (marked(states[index].node, seq, p, now) != verdict
            || marked(earlier, seq, p, now) != verdict) begin
          ambiguous = 1;
        end
      end
    endfunction

    function void mark(hsr_node node, int q, logic [15:0] seq, bit forwarded);
      if (forwarded) node.sent[q][seq%64] = 1'b1;
    endfunction

    // Frame-end access of a good tagged frame that is not the node's own.
    // Returns deliver; keep is to_host and stored.
    function bit frame_end(logic [47:0] mac, logic [15:0] seq, int p, bit forwarded, bit keep,
                           logic [15:0] now, realtime at);
      bit deliver;
      deliver = decide(mac, seq, p, forwarded, keep, now);
      if (last_row != ROW_N2) remember(mac, at, find(mac));
      return deliver;
    endfunction

    function bit decide(logic [47:0] mac, logic [15:0] seq, int p, bit forwarded, bit keep,
                        logic [15:0] now);
      hsr_node     node;
      hsr_node     place;
      logic [15:0] a;
      logic [15:0] d;
      logic [15:0] ta;
      logic [15:0] td;
      bit          open;
      bit          quiet;
      bit          deliver;
      int          q;
      int          position;

      q        = 1 - p;
      position = seq % 64;
      node     = find(mac);

      // new node
      if (node == null || !live(node, now)) begin
        place = allocate(mac, now);
        if (place == null) begin
          last_row = ROW_N2;
          bump("TABLE_FULL");
          return keep;
        end
        if (node != null && node != place) clear_node(node);
        clear_node(place);
        place.valid = 1;
        place.mac   = mac;
        place.base  = seq;
        place.last  = now;
        mark(place, q, seq, forwarded);
        if (keep) place.host[position] = 1'b1;
        last_row = ROW_N1;
        bump("NODE_NEW");
        return keep;
      end

      a     = seq - node.base;
      d     = node.base - seq;
      ta    = seq - node.tbase;
      td    = node.tbase - seq;
      open  = node.trial && (now - node.tlast) <= 16'(TRIAL_LIFE_MS);
      quiet = (now - node.last) >= 16'(QUIET_MS);

      // main window
      if (d <= 16'd63) begin
        deliver = keep && !node.host[position];
        mark(node, q, seq, forwarded);
        if (deliver) node.host[position] = 1'b1;
        node.trial = 0;
        node.last  = now;
        last_row   = ROW_C1;
        return deliver;
      end

      // confirm of the trial by the other port: a copy seen on one port
      // counts as sent on the other
      if (open && td <= 16'd63 && node.tseen[q][position] && quiet) begin
        deliver      = keep && !node.thost[position];
        node.base    = node.tbase;
        node.host    = node.thost;
        node.sent[0] = node.tseen[1];
        node.sent[1] = node.tseen[0];
        mark(node, q, seq, forwarded);
        if (deliver) node.host[position] = 1'b1;
        node.trial = 0;
        node.last  = now;
        last_row   = ROW_C2;
        return deliver;
      end

      // repeat inside the trial
      if (open && td <= 16'd63) begin
        deliver                  = keep && !node.thost[position];
        node.tseen[p][position]  = 1'b1;
        if (deliver) node.thost[position] = 1'b1;
        node.tlast = now;
        last_row   = ROW_C3;
        bump("OUT_OF_WINDOW");
        return deliver;
      end

      // ahead of the window
      if (a >= 16'd1 && a <= 16'd32767) begin
        if (a >= 16'd64) begin
          node.sent = '{64'h0, 64'h0};
          node.host = 0;
        end else begin
          for (int step = 1; step <= int'(a); step++) begin
            node.sent[0][(node.base+16'(step))%64] = 1'b0;
            node.sent[1][(node.base+16'(step))%64] = 1'b0;
            node.host[(node.base+16'(step))%64]    = 1'b0;
          end
        end
        node.base = seq;
        mark(node, q, seq, forwarded);
        if (keep) node.host[position] = 1'b1;
        node.trial = 0;
        node.last  = now;
        last_row   = ROW_C4;
        return keep;
      end

      // behind the window: open or extend the trial
      if (open && ta >= 16'd1 && ta <= 16'd32767) begin
        if (ta >= 16'd64) begin
          node.tseen = '{64'h0, 64'h0};
          node.thost = 0;
        end else begin
          for (int step = 1; step <= int'(ta); step++) begin
            node.tseen[0][(node.tbase+16'(step))%64] = 1'b0;
            node.tseen[1][(node.tbase+16'(step))%64] = 1'b0;
            node.thost[(node.tbase+16'(step))%64]    = 1'b0;
          end
        end
      end else begin
        node.tseen = '{64'h0, 64'h0};
        node.thost = 0;
        node.trial = 1;
      end
      node.tbase              = seq;
      node.tseen[p][position] = 1'b1;
      node.thost[position]    = keep;
      node.tlast              = now;
      last_row                = ROW_C5;
      bump("OUT_OF_WINDOW");
      return keep;
    endfunction

    function int stash_used();
      int used;
      used = 0;
      foreach (stash[index]) if (stash[index].valid) used++;
      return used;
    endfunction
  endclass

  // ===========================================================================
  // Expected transmitted frames
  // ===========================================================================

  // A frame expected on an egress port. Forwarded frames are byte-identical
  // with their FCS; a bad one is stomped or dropped. Local frames carry the
  // tag of the port.
  class hsr_tx_expect;
    int          id;
    tx_kind_e    kind;
    int          port;           // egress port
    bytes_t      data;           // DA through FCS as it must leave
    string       what;

    // forwarded frames
    int          from_port;
    gmii_rx_item item;
    bit          bad;            // ends stomped, or is dropped before it starts
    bit          must_start;     // bad, but surely started: the stomp must be seen
    bit          may_refuse;     // admission may be refused by a full buffer
    bit          may_end_first;  // from a receive backlog, may end before its verdict
    bit          measure;        // egress idle: SFD latency is measured
    bit          vlan;
    bit          oversize;
    int          words;          // forward buffer entries it takes
    realtime     t_ready;        // latest moment its verdict is out

    // local frames
    int          local_id;
    bit          ts_req;
    logic [ 7:0] ts_tag;
    int          seq;
    host_tx_item host_item;
    bit          optional;       // a port transition may keep it off the port

    // outcome
    bit          sent;
    bit          skipped;
    realtime     t_en;
    realtime     t_sfd;
    realtime     t_end;
  endclass

  // A frame expected on AXI4-Stream RX
  class hsr_host_expect;
    int          id;
    int          port;
    logic [31:0] header     [4];
    bytes_t      data;
    real         stamp_ns;
    realtime     t_end;
    gmii_rx_item item;
    string       what;
    bit          either_port;     // the other port's copy may be delivered instead
    logic [31:0] other_header[4];
    real         other_stamp_ns;
    gmii_rx_item other_item;
  endclass

  // a stored host frame and the SFDs of its copies
  class hsr_local_record;
    host_tx_item item;
    bit          want[2];
    realtime     t_en[2];
  endclass

  // a transmit checker, as the model calls it back
  virtual class hsr_tx_listener extends tx_listener;
    pure virtual function void retry_orphans();
  endclass

  // ===========================================================================
  // Node model
  // ===========================================================================

  // The node: every received frame is judged at its end by the frame rules,
  // the header and frame-end accesses and the host ring; host frames are
  // judged in the order the stream takes them.
  //   frame_end(item)          receive driver callback
  //   host_frame(item, ...)    a host frame queued on AXI4-Stream TX
  //   fwd_q[q], exp_q[q], nrm_q[q]   frames expected on egress port q
  //   host_q                   frames expected on AXI4-Stream RX, in verdict order
  //   counted(name, port)      counter of the register map (port -1: node)
  //   forward_of / deliver_of[item_key(item)]   decisions per received frame
  //   from_backlog[item_key(item)]  frames whose forwarding may be dropped at their end
  //   port_up[q], buffer_may_fill, host_held    what the test knows
  class hsr_model extends rx_listener;
    hsr_clock          clock;
    hsr_settings       settings;
    hsr_dd_model       dd;

    // expectations
    hsr_tx_expect      fwd_q      [2][$];  // by egress port
    hsr_tx_expect      exp_q      [2][$];
    hsr_tx_expect      nrm_q      [2][$];
    hsr_host_expect    host_q     [$];
    hsr_local_record   local_log  [$];
    int                next_id;
    int                host_seq;
    int                local_count;

    // state the testbench knows
    bit                port_up    [2];     // transmit port up, as the testbench sets it
    bit                buffer_may_fill;    // a refusal is taken when the fill bound allows it
    bit                core_in_reset;
    realtime           core_reset_end;
    realtime           rx_reset_end[2];
    real               reset_guard_ns;
    real               ambiguity_ns;
    int                ring_words [2];
    int                ring_frames[2];
    bit                host_held;          // the host takes nothing at the moment
    bit                from_backlog[string];  // by item_key: released from a receive backlog
    int                unsent;             // local frames stored, not yet sent on every up port

    // counters by register name
    longint            count[string];

    // decisions of the last frame, for tests
    bit                last_forward;
    bit                last_deliver;
    dd_row_e           last_row;
    dd_row_e           rows_log[$];
    bit                forward_of[string];  // by item_key
    bit                deliver_of[string];
    int                frames_seen;

    // transmit side as the checkers saw it
    realtime           tx_last_end[2];
    realtime           tx_recent_en [2][$];
    realtime           tx_recent_end[2][$];
    hsr_tx_listener    port_checker[2];
    int                must_count[2];     // bad frames surely started, by egress port

    function new();
      clock          = new();
      settings       = new();
      dd             = new();
      reset_guard_ns = 1000.0;
      ambiguity_ns   = 24.0;
      port_up        = '{1, 1};
      buffer_may_fill = 1;
      reset();
    endfunction

    // state after a core reset
    function void reset();
      settings.reset();
      dd.reset();
      clock.restart();
      for (int port = 0; port < 2; port++) begin
        fwd_q[port].delete();
        exp_q[port].delete();
        nrm_q[port].delete();
        ring_words[port]  = 0;
        ring_frames[port] = 0;
      end
      host_q.delete();
      count.delete();
      host_seq    = 0;
      unsent      = 0;
    endfunction

    // the core edge at which the reset is released; the next is edge 1
    function void core_released(realtime when);
      clock.epoch    = when + 3.0 * CORE_PERIOD_NS;
      core_reset_end = when;
      core_in_reset  = 0;
    endfunction

    function string counter_name(string name, int port);
      if (port < 0) return name;
      return {name, "_", port_name(port)};
    endfunction

    function void bump(string name, int port, int amount = 1);
      string key;
      key = counter_name(name, port);
      if (count.exists(key)) count[key] += amount;
      else count[key] = amount;
    endfunction

    function longint counted(string name, int port);
      string key;
      key = counter_name(name, port);
      if (name == "DD.TABLE_FULL") return dd.counted("TABLE_FULL");
      if (name == "DD.NODE_NEW") return dd.counted("NODE_NEW");
      return count.exists(key) ? count[key] : 0;
    endfunction

    // no frame was on the wire of port q at 'when'
    function bit egress_idle(int q, realtime when);
      for (int index = 0; index < tx_recent_en[q].size(); index++) begin
        if (tx_recent_en[q][index] < when && tx_recent_end[q][index] + 12.0 * BYTE_NS > when) return 0;
      end
      return 1;
    endfunction

    function void tx_seen(int q, realtime t_en, realtime t_end);
      tx_last_end[q] = t_end;
      tx_recent_en[q].push_back(t_en);
      tx_recent_end[q].push_back(t_end);
      if (tx_recent_en[q].size() > 16) begin
        void'(tx_recent_en[q].pop_front());
        void'(tx_recent_end[q].pop_front());
      end
    endfunction

    function string item_key(gmii_rx_item item);
      return $sformatf("%0d.%0d", item.port, item.id);
    endfunction

    function real stamp_of(gmii_rx_item item);
      return clock.mono_at(item.t_sfd) - real'(settings.rx_phy_delay[item.port]);
    endfunction

    // -------------------------------------------------------------------------
    // Forward buffer bound
    // -------------------------------------------------------------------------

    // Upper bound of the words held in the buffer of ingress p when a frame
    // starts at 'when': every earlier frame of p not yet taken by port q,
    // less the words port q has surely taken of the frame it sends.
    function int fill_bound(int p, realtime when);
      int words;
      words = 0;
      for (int index = 0; index < fwd_q[1-p].size(); index++) begin
        hsr_tx_expect entry;
        entry = fwd_q[1-p][index];
        if (entry.skipped) continue;
        if (entry.sent && entry.t_end < when) continue;
        if (entry.sent && entry.t_sfd < when) begin
          words += entry.words - int'($floor((when - entry.t_sfd) / (4.0 * BYTE_NS))) + 4;
        end else begin
          words += entry.words;
        end
      end
      return words;
    endfunction

    // -------------------------------------------------------------------------
    // Host ring
    // -------------------------------------------------------------------------

    // Keep rule at the frame end. A fill near the headroom while the host
    // reads cannot be predicted to the cycle and is refused as stimulus.
    function bit ring_keep(int port, int host_length, string what);
      int fill;
      fill = ring_words[port] + 4 + (host_length + 4 + 3) / 4;
      if (!host_held && ring_words[port] > 0 && fill > settings.headroom_words - 48
          && fill <= settings.headroom_words + 48) begin
        fail($sformatf("stimulus: %s finds ring %s at fill %0d near the headroom while the host reads",
                       what, port_name(port), fill));
      end
      return fill <= settings.headroom_words && fill <= RING_WORDS
          && ring_frames[port] < RING_FRAMES;
    endfunction

    // -------------------------------------------------------------------------
    // A frame received on a port
    // -------------------------------------------------------------------------

    virtual function void frame_end(gmii_rx_item item);
      bytes_t         carried;
      hsr_view        view;
      int             p;
      int             q;
      bit             crc_bad;
      bit             er;
      bit             runt;
      bit             oversize;
      bit             aborted;
      bit             good;
      bit             candidate;
      bit             dup;
      bit             admitted;
      bit             forward;
      bit             to_host;
      bit             access;
      bit             kept;
      bit             deliver;
      logic    [15:0] now;
      string          what;

      frames_seen++;
      p = item.port;
      q = 1 - p;
      what = $sformatf("port %s frame %0d %s", port_name(p), item.id, item.tag);
      last_forward = 0;
      last_deliver = 0;
      last_row     = ROW_NONE;
      forward_of[item_key(item)] = 0;
      deliver_of[item_key(item)] = 0;

      // bursts that start no frame, and frames the core flush drops
      if (item.bad_preamble || item.er_preamble || item.data.size() == 0) return;
      if (core_in_reset || item.t_start < core_reset_end) return;
      aborted = 0;
      if (item.reset_hit) begin
        if (item.reset_byte >= 24) aborted = 1;
        else if (item.reset_byte >= 0) begin
          fail($sformatf("stimulus: receive reset at byte %0d of %s", item.reset_byte, what));
          return;
        end else return;
      end
      // a reset that ends after the frame started hit the frame itself
      if (item.t_start < core_reset_end + reset_guard_ns
          || (rx_reset_end[p] <= item.t_start && item.t_start < rx_reset_end[p] + reset_guard_ns)) begin
        fail($sformatf("stimulus: %s starts within %0.0f ns of a reset", what, reset_guard_ns));
      end

      // status over the bytes the stream carried
      for (int index = 0; index < item.data.size() && index < FRAME_MAX; index++) begin
        if (aborted && index >= item.reset_byte) break;
        carried.push_back(item.data[index]);
      end
      view     = new(carried);
      crc_bad  = !fcs_ok(carried);
      er       = item.er_at >= 0 && item.er_at < carried.size();
      runt     = carried.size() < 64;
      oversize = item.data.size() > FRAME_MAX;
      good     = !(crc_bad || er || runt || oversize || aborted);
      now      = 16'(clock.ms_at(item.t_end + 20.0 * CORE_PERIOD_NS));

      bump("RECEIVED", p);
      if (!settings.port_enable[p]) return;
      if (!good) bump("CRC_ERR", p);
      else if (view.has_tag && view.own_src(settings)) bump("OWN_REMOVED", p);
      else if (!view.has_tag) bump("UNTAGGED", p);
      if (good && view.lsdu_err) bump("LSDU_ERR", p);

      // header access and forwarding
      candidate = view.has_tag && !view.own_src(settings) && !view.own_dst(settings);
      forward   = 0;
      if (candidate) begin
        bit      unsure;
        realtime header_at;
        header_at = item.t_sfd + (view.vlan ? 22 : 18) * BYTE_NS;
        dd.header(view.src, view.seq, p, 16'(clock.ms_at(header_at)), header_at, dup, unsure);
        if (unsure) begin
          fail($sformatf("stimulus: the header of %s is within %0.0f ns of a frame end that changes its verdict",
                         what, dd.order_margin_ns));
        end
        admitted = settings.fwd_enable && port_up[q];
        if (dup) bump("FWD_DUP", p);
        else if (!admitted) bump("NOT_ADMITTED", p);
        else forward = 1;
      end
      if (forward) expect_forward(item, view, good, oversize, what);

      // The header record of a frame of at most 20 bytes (24 with a VLAN
      // TPID) comes with its end word, so the frame ends before its verdict.
      // The forward buffer drops and counts it if it was admitted.
      if (!forward && !aborted && settings.fwd_enable && port_up[q]
          && carried.size() <= (view.vlan ? 24 : 20)) begin
        bump("FWD_DROPPED", p);
      end
      last_forward = forward;
      forward_of[item_key(item)] = forward;

      // frame-end access and host delivery
      to_host = !(view.has_tag && view.own_src(settings)) && view.taken(settings);
      access  = view.has_tag && !view.own_src(settings);
      kept    = 0;
      if (good && to_host) begin
        kept = ring_keep(p, view.host_bytes().size(), what);
        if (!kept) bump("RING_DROP", p);
      end
      deliver = good && to_host && kept;
      if (good && access) begin
        deliver  = dd.frame_end(view.src, view.seq, p, forward, to_host && kept, now, item.t_end);
        last_row = dd.last_row;
        rows_log.push_back(last_row);
        if (to_host && kept && !deliver) begin
          bump("HOST_DUP", p);
          note_duplicate(item, view);
        end
      end
      last_deliver = deliver;
      deliver_of[item_key(item)] = deliver;
      if (deliver) expect_host(item, view, what);
    endfunction

    // a forwarded frame on the other port
    function void expect_forward(gmii_rx_item item, hsr_view view, bit good, bit oversize,
                                 string what);
      hsr_tx_expect entry;
      int           p;
      p                = item.port;
      entry            = new();
      entry.id         = next_id++;
      entry.kind       = KIND_FWD;
      entry.port       = 1 - p;
      entry.from_port  = p;
      entry.item       = item;
      entry.data       = view.data;
      entry.bad        = !good;
      entry.oversize   = oversize;
      entry.vlan       = view.vlan;
      entry.words      = (view.data.size() + 3) / 4;
      entry.t_ready    = item.t_sfd + (view.vlan ? 22 : 18) * BYTE_NS + 120.0;
      entry.what       = $sformatf("%s forwarded to %s", what, port_name(1 - p));
      entry.may_refuse = buffer_may_fill && fill_bound(p, item.t_sfd) > FWD_ADMIT_FILL - 8;
      entry.may_end_first = from_backlog.exists(item_key(item));
      entry.measure    = !entry.may_end_first && pending_tx(1 - p) == 0
          && egress_idle(1 - p, item.t_sfd);
      // a bad frame long enough to have started on an idle port is stomped
      entry.must_start = !good && entry.measure && !entry.may_refuse
          && (item.t_end - item.t_sfd) > FWD_BOUND_NS + 200.0;
      if (oversize) bump("OVERSIZE_CUT", p);
      if (entry.must_start) must_count[1-p]++;
      fwd_q[1-p].push_back(entry);
      if (port_checker[1-p] != null) port_checker[1-p].retry_orphans();
    endfunction

    // a frame for the host
    function void expect_host(gmii_rx_item item, hsr_view view, string what);
      hsr_host_expect entry;
      int             p;
      p                = item.port;
      entry            = new();
      entry.id         = next_id++;
      entry.port       = p;
      entry.item       = item;
      entry.t_end      = item.t_end;
      entry.data       = view.host_bytes();
      entry.stamp_ns   = stamp_of(item);
      entry.what       = what;
      entry.header[0]  = {
        8'h00,
        view.has_tag ? view.path : 4'h0,
        view.has_tag && view.lsdu_err,
        view.vlan,
        !view.has_tag,
        p[0],
        16'(entry.data.size())
      };
      entry.header[1]  = {16'h0, view.has_tag ? view.seq : 16'h0};
      entry.header[2]  = '0;
      entry.header[3]  = '0;
      host_q.push_back(entry);
      ring_words[p] += 4 + (entry.data.size() + 3) / 4;
      ring_frames[p]++;
      bump("DELIVERED", p);
    endfunction

    // a duplicate copy that ended close to its delivered twin
    function void note_duplicate(gmii_rx_item item, hsr_view view);
      for (int index = host_q.size() - 1; index >= 0; index--) begin
        hsr_host_expect twin;
        twin = host_q[index];
        if (item.t_end - twin.t_end > ambiguity_ns) break;
        if (twin.port == item.port || twin.either_port) continue;
        if (twin.header[1][15:0] != view.seq) continue;
        if (get48(twin.data, 6) != view.src) continue;
        twin.either_port        = 1;
        twin.other_item         = item;
        twin.other_stamp_ns     = stamp_of(item);
        twin.other_header       = twin.header;
        twin.other_header[0][16] = item.port[0];
        twin.other_header[0][23:20] = view.path;
        break;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Host transmit
    // -------------------------------------------------------------------------

    // a host frame, in the order the stream takes it
    function void host_frame(host_tx_item host_item, bit express, bit ts_req,
                             logic [7:0] ts_tag, bit optional = 0);
      int size;
      size = host_item.data.size();
      if (size < HOST_FRAME_MIN || size > HOST_FRAME_MAX) begin
        bump("HOST_TX_DROP_SIZE", -1);
        return;
      end
      bump("HOST_TX_STORED", -1);
      begin
        hsr_local_record record;
        record      = new();
        record.item = host_item;
        record.want = port_up;
        local_log.push_back(record);
      end
      for (int port = 0; port < 2; port++) begin
        hsr_tx_expect entry;
        if (!port_up[port]) continue;
        entry           = new();
        entry.id        = next_id++;
        entry.kind      = express ? KIND_EXP : KIND_NRM;
        entry.port      = port;
        entry.local_id  = local_count;
        entry.host_item = host_item;
        entry.ts_req    = ts_req;
        entry.ts_tag    = ts_tag;
        entry.seq       = host_seq;
        entry.optional  = optional;
        entry.data      = local_frame(host_item.data, settings.net_id, port, 16'(host_seq));
        entry.what      = $sformatf("local %s frame %0d (seq %0d, %0d bytes) on %s",
                                    express ? "express" : "normal", local_count, host_seq, size,
                                    port_name(port));
        if (express) exp_q[port].push_back(entry);
        else nrm_q[port].push_back(entry);
      end
      host_seq = (host_seq + 1) % 65536;
      local_count++;
    endfunction


    // a local frame left on a port; it is freed once sent on every up port
    function void local_sent(hsr_tx_expect entry);
      for (int index = local_log.size() - 1; index >= 0; index--) begin
        if (local_log[index].item == entry.host_item) begin
          local_log[index].t_en[entry.port] = entry.t_en;
          return;
        end
      end
    endfunction

    // The most frames that were surely stored and not yet sent on every
    // port when a later host frame was admitted (its first beat): stored
    // before that beat, and a copy whose preamble started after it.
    function int worst_unsent();
      int worst;
      worst = 0;
      for (int later = 0; later < local_log.size(); later++) begin
        realtime admitted;
        int      unsent_now;
        admitted   = local_log[later].item.t_first;
        unsent_now = 0;
        for (int earlier = 0; earlier < later; earlier++) begin
          hsr_local_record record;
          record = local_log[earlier];
          if (record.item.t_last >= admitted - 2.0 * CORE_PERIOD_NS) continue;
          for (int port = 0; port < 2; port++) begin
            if (record.want[port] && record.t_en[port] > admitted) begin
              unsent_now++;
              break;
            end
          end
        end
        if (unsent_now > worst) worst = unsent_now;
      end
      return worst;
    endfunction

    // Frames still to come on a port. A bad frame that may be dropped counts
    // until it has surely started, a frame a full buffer may refuse until the
    // buffer has surely drained.
    function int pending_tx(int port);
      int pending;
      pending = 0;
      for (int index = 0; index < fwd_q[port].size(); index++) begin
        hsr_tx_expect entry;
        entry = fwd_q[port][index];
        if (entry.sent || entry.skipped) continue;
        if (entry.bad && !entry.must_start && $realtime > entry.item.t_end + 3000.0) continue;
        if (entry.may_end_first && $realtime > entry.item.t_end + 3000.0) continue;
        if (entry.may_refuse && $realtime > entry.item.t_end + 100000.0) continue;
        pending++;
      end
      return pending + exp_q[port].size() + nrm_q[port].size();
    endfunction
  endclass

  // ===========================================================================
  // GMII transmit monitor with the position of TX_ER
  // ===========================================================================

  class hsr_tx_frame extends gmii_tx_frame;
    int er_at;      // first byte after the SFD with TX_ER, -1 when none
    int er_bytes;   // bytes with TX_ER
    function new();
      er_at = -1;
    endfunction
  endclass

  // GMII transmit monitor; each frame goes to every listener
  //   listeners      tx_listener handles (checker, ring)
  //   pcap           capture file of the port, every frame with an SFD
  //   busy, last_end, last_sfd
  class hsr_tx_monitor;
    virtual tbr_gmii_tx_if vif;
    int                    port;
    real                   half_period;
    pcap_writer            pcap;
    tx_listener            listeners[$];
    int                    count;
    int                    fragments;
    bit                    busy;
    realtime               last_end;
    realtime               last_sfd;

    function new(virtual tbr_gmii_tx_if vif, int port, real half_period);
      this.vif         = vif;
      this.port        = port;
      this.half_period = half_period;
    endfunction

    // Samples on the falling edge and stamps each byte with the rising edge
    // before it, which launched it.
    task run();
      hsr_tx_frame frame;
      bit          after_sfd;
      realtime     edge_time;
      busy = 0;
      forever begin
        @(negedge vif.clk);
        edge_time = $realtime - half_period;
        if (vif.tx_en === 1'b1) begin
          if (!busy) begin
            frame      = new();
            frame.port = port;
            frame.t_en = edge_time;
            busy       = 1;
            after_sfd  = 0;
          end
          if (vif.tx_er === 1'b1) begin
            frame.tx_er_seen = 1;
            if (frame.er_at < 0) frame.er_at = frame.raw.size();
            frame.er_bytes++;
          end
          if (after_sfd) frame.raw.push_back(vif.txd);
          else if (vif.txd === 8'hD5 && frame.preamble > 0) begin
            after_sfd   = 1;
            frame.t_sfd = edge_time;
            last_sfd    = edge_time;
            foreach (listeners[index]) listeners[index].tx_sfd(frame);
          end else if (vif.txd === 8'h55) frame.preamble++;
          else fail($sformatf("port %s: byte %02x in the preamble", port_name(port), vif.txd));
        end else begin
          if (vif.tx_er === 1'b1) begin
            fail($sformatf("port %s: TX_ER without TX_EN", port_name(port)));
          end
          if (busy) begin
            busy        = 0;
            frame.t_end = edge_time;
            last_end    = edge_time;
            finish(frame, after_sfd);
          end
        end
      end
    endtask

    function void finish(hsr_tx_frame frame, bit had_sfd);
      if (!had_sfd || frame.raw.size() < 5) begin
        frame.fragment = 1;
        fragments++;
      end else begin
        frame.fcs_good = fcs_ok(frame.raw);
        frame.data     = strip(frame.raw, 4);
        if (pcap != null) pcap.write(frame.t_sfd, frame.data);
      end
      count++;
      foreach (listeners[index]) listeners[index].tx_frame(frame);
    endfunction
  endclass


  // ===========================================================================
  // Transmit checker of one port
  // ===========================================================================

  // Matches each frame sent on a port against the model's queues: forwarded
  // frames in arrival order, local express and normal frames in store order.
  // Checks the choice bounds, the gap and the preamble, and measures the SFD
  // latencies.
  //
  //   fragments_allowed  bursts without SFD are legal (a chosen frame dropped)
  //   cut_allowed        the next frame may be cut by the port going down
  //   measure_local      local latency is measured (ports idle otherwise)
  //   stamp_t / stamp_tag  SFD times of local frames that asked for a stamp
  class hsr_tx_checker extends hsr_tx_listener;
    hsr_model     model;
    int           port;
    int           fragments_allowed;
    int           cut_allowed;
    bit           measure_local;

    // history of the starts on this port
    tx_kind_e     start_kind[$];
    realtime      start_time[$];
    realtime      last_end;
    realtime      prev_end;
    realtime      last_fwd_start;
    realtime      last_exp_start;

    // observed events, for the transmit counters
    int           sent_fwd;
    int           sent_local;
    int           stomped;
    int           fragments;
    int           cuts;
    int           fwd_waited;     // forwarded frames that waited behind local frames
    int           exp_waited;     // express frames that waited behind a forwarded one

    // measurements
    real          worst_fwd_ns[2];   // untagged, VLAN-has_tag
    int           fwd_measured[2];
    real          worst_local_ns;
    int           local_measured;
    realtime      stamp_t[$];
    logic [7:0]   stamp_tag[$];

    // stomped frames seen before the end of their received frame: a frame
    // cut by a receive reset leaves the port before its driver ends it
    hsr_tx_frame  orphans[$];
    string        orphan_where[$];

    function new(hsr_model model, int port);
      this.model     = model;
      this.port      = port;
      last_end       = -1.0e9;
      last_fwd_start = -1.0e9;
      last_exp_start = -1.0e9;
    endfunction

    function void reset();
      start_kind.delete();
      start_time.delete();
      stamp_t.delete();
      stamp_tag.delete();
      last_fwd_start = -1.0e9;
      last_exp_start = -1.0e9;
      sent_fwd       = 0;
      sent_local     = 0;
      stomped        = 0;
    endfunction

    // starts of one kind in (after, limit)
    function int starts_between(tx_kind_e kind, realtime after, realtime limit);
      int starts;
      starts = 0;
      for (int index = start_time.size() - 1; index >= 0; index--) begin
        if (start_time[index] <= after) break;
        if (start_time[index] < limit && start_kind[index] == kind) starts++;
      end
      return starts;
    endfunction

    virtual function void tx_frame(gmii_tx_frame frame);
      hsr_tx_frame sent;
      $cast(sent, frame);
      check_frame(sent);
    endfunction

    function void check_frame(hsr_tx_frame frame);
      string where;
      where = $sformatf("port %s at %0.1f ns", port_name(port), frame.t_en);

      if (frame.t_en - last_end < 12.0 * BYTE_NS - 0.5) begin
        fail($sformatf("%s: gap of %0.1f ns before the burst", where, frame.t_en - last_end));
      end
      prev_end                = last_end;
      last_end                = frame.t_end;
      model.tx_seen(port, frame.t_en, frame.t_end);

      // a preamble without a frame: the chosen forwarded frame was dropped
      if (frame.fragment && frame.t_sfd == 0.0 && frame.preamble == 7 && !frame.tx_er_seen) begin
        hsr_tx_expect head;
        fragments++;
        head = oldest_forward();
        if (head != null && head.bad && !head.must_start) void'(skip(head));
        else if (fragments_allowed > 0) fragments_allowed--;
        else fail($sformatf("%s: preamble without a frame", where));
        return;
      end
      if (cut_allowed > 0 && (frame.fragment || !frame.fcs_good) && !frame.tx_er_seen) begin
        cut_allowed--;
        cuts++;
        drop_head_of_cut(frame);
        return;
      end
      check(!frame.fragment, $sformatf("%s: burst of %0d preamble bytes and %0d bytes cut",
                                       where, frame.preamble, frame.raw.size()));
      if (frame.fragment) return;
      check(frame.preamble == 7, $sformatf("%s: preamble of %0d bytes", where, frame.preamble));
      if (frame.tx_er_seen) stomped++;

      if (get48(frame.raw, 6) == model.settings.own_mac && get48(frame.raw, 6) != 48'h0) begin
        match_local(frame, where);
      end else begin
        match_forward(frame, where);
      end
    endfunction

    function hsr_tx_expect oldest_forward();
      for (int index = 0; index < model.fwd_q[port].size(); index++) begin
        if (!model.fwd_q[port][index].sent && !model.fwd_q[port][index].skipped) begin
          return model.fwd_q[port][index];
        end
      end
      return null;
    endfunction

    function bit is_prefix(bytes_t part, bytes_t whole);
      if (part.size() > whole.size()) return 0;
      foreach (part[index]) if (part[index] !== whole[index]) return 0;
      return 1;
    endfunction

    // a frame cut by the port going down leaves its queue
    function void drop_head_of_cut(hsr_tx_frame frame);
      hsr_tx_expect head;
      head = oldest_forward();
      if (head != null && is_prefix(frame.raw, head.data)) begin
        head.skipped = 1;
        return;
      end
      if (model.exp_q[port].size() > 0 && is_prefix(frame.raw, model.exp_q[port][0].data)) begin
        void'(model.exp_q[port].pop_front());
      end else if (model.nrm_q[port].size() > 0
                   && is_prefix(frame.raw, model.nrm_q[port][0].data)) begin
        void'(model.nrm_q[port].pop_front());
      end
    endfunction

    // -------------------------------------------------------------------------
    // Forwarded frames
    // -------------------------------------------------------------------------

    function void match_forward(hsr_tx_frame frame, string where);
      hsr_tx_expect entry;
      int           index;
      index = 0;
      while (index < model.fwd_q[port].size()) begin
        entry = model.fwd_q[port][index];
        if (entry.sent || entry.skipped) begin
          index++;
          continue;
        end
        if (forward_matches(entry, frame)) break;
        if (skip(entry)) begin
          index++;
          continue;
        end
        fail($sformatf("%s: forwarded frame differs from the oldest expected, %s: sent %0d bytes %s%s, expected %0d bytes %s",
                       where, entry.what, frame.raw.size(), hex_of(frame.raw, 40),
                       frame.tx_er_seen ? " with TX_ER" : "", entry.data.size(),
                       hex_of(entry.data, 40)));
        return;
      end
      if (index >= model.fwd_q[port].size()) begin
        if (frame.tx_er_seen) begin
          orphans.push_back(frame);
          orphan_where.push_back(where);
          return;
        end
        fail($sformatf("%s: unexpected forwarded frame of %0d bytes%s: %s", where,
                       frame.raw.size(), frame.tx_er_seen ? " with TX_ER" : "",
                       hex_of(frame.raw, 40)));
        return;
      end
      entry.sent  = 1;
      entry.t_en  = frame.t_en;
      entry.t_sfd = frame.t_sfd;
      entry.t_end = frame.t_end;
      sent_fwd++;
      if (!entry.bad) model.bump("FORWARDED", entry.from_port);
      check_forward_bound(entry, where);
      start_kind.push_back(KIND_FWD);
      start_time.push_back(frame.t_en);
      last_fwd_start = frame.t_en;

      // SFD in to SFD out with an idle egress
      if (entry.measure && prev_end < entry.item.t_sfd && !entry.bad) begin
        real latency;
        latency = frame.t_sfd - entry.item.t_sfd;
        fwd_measured[entry.vlan]++;
        if (latency > worst_fwd_ns[entry.vlan]) worst_fwd_ns[entry.vlan] = latency;
        check(latency <= FWD_BOUND_NS, $sformatf(
              "%s: SFD in to SFD out %0.1f ns, bound %0.0f ns", entry.what, latency, FWD_BOUND_NS));
      end
      prune();
    endfunction

    // An expected frame that is not sent: a bad frame dropped before it
    // started, a frame of a receive backlog that ended before its verdict,
    // or a frame a full buffer may have refused. A frame that may have been
    // dropped or refused counts in one of the two counters.
    function bit skip(hsr_tx_expect entry);
      bit may_drop;
      may_drop = entry.bad && !entry.must_start || entry.may_end_first;
      if (!may_drop && !entry.may_refuse) return 0;
      entry.skipped = 1;
      if (may_drop && entry.may_refuse) begin
        model.bump("DROP_OR_REFUSE", entry.from_port);
        if (entry.oversize) begin
          model.bump("OVERSIZE_CUT", entry.from_port, -1);
          model.bump("OVERSIZE_MAYBE", entry.from_port);
        end
      end else if (may_drop) begin
        model.bump("FWD_DROPPED", entry.from_port);
      end else begin
        model.bump("NOT_ADMITTED", entry.from_port);
        if (entry.oversize) model.bump("OVERSIZE_CUT", entry.from_port, -1);
      end
      return 1;
    endfunction

    // A good frame leaves byte-identical with its FCS and without TX_ER. A
    // bad one leaves stomped: its bytes, the last with TX_ER, or one 0x00
    // byte with TX_ER after the bytes of an aborted end word.
    function bit forward_matches(hsr_tx_expect entry, hsr_tx_frame frame);
      int size;
      if (!entry.bad) return !frame.tx_er_seen && same_bytes(frame.raw, entry.data);
      if (!frame.tx_er_seen) return 0;
      size = frame.raw.size();
      if (frame.er_at != size - 1 || frame.er_bytes != 1) return 0;
      if (size > entry.data.size() + 1) return 0;
      for (int index = 0; index < size - 1; index++) begin
        if (frame.raw[index] !== entry.data[index]) return 0;
      end
      if (size == entry.data.size() + 1) return frame.raw[size-1] == 8'h00;
      return size == entry.data.size() && frame.raw[size-1] == entry.data[size-1]
          || entry.item.reset_hit;
    endfunction

    // A forwarded frame waits at most for the frame on the wire, one express
    // and one normal frame, from the first choice at which it waits.
    function void check_forward_bound(hsr_tx_expect entry, string where);
      realtime from;
      int      express;
      int      normal;
      from    = entry.t_ready > last_fwd_start ? entry.t_ready : last_fwd_start;
      express = starts_between(KIND_EXP, from, entry.t_en);
      normal  = starts_between(KIND_NRM, from, entry.t_en);
      if (express + normal > 0) fwd_waited++;
      check(express <= 1 && normal <= 1, $sformatf(
            "%s: %s waited for %0d express and %0d normal frames", where, entry.what, express,
            normal));
    endfunction

    // a new expectation may belong to a stomped frame already seen
    virtual function void retry_orphans();
      hsr_tx_frame frame;
      string       where;
      if (orphans.size() == 0) return;
      frame = orphans.pop_front();
      where = orphan_where.pop_front();
      match_forward(frame, where);
    endfunction

    // old entries are kept for the fill bound only
    function void prune();
      while (model.fwd_q[port].size() > 0
             && (model.fwd_q[port][0].sent || model.fwd_q[port][0].skipped)
             && model.fwd_q[port].size() > 64) begin
        void'(model.fwd_q[port].pop_front());
      end
      while (model.fwd_q[port].size() > 0
             && (model.fwd_q[port][0].skipped
                 || (model.fwd_q[port][0].sent && model.fwd_q[port][0].t_end < last_end - 2.0e4))) begin
        void'(model.fwd_q[port].pop_front());
      end
    endfunction

    // -------------------------------------------------------------------------
    // Local frames
    // -------------------------------------------------------------------------

    function void match_local(hsr_tx_frame frame, string where);
      hsr_tx_expect entry;
      entry = null;
      while (entry == null) begin
        if (model.exp_q[port].size() > 0 && same_bytes(frame.raw, model.exp_q[port][0].data)) begin
          entry = model.exp_q[port].pop_front();
        end else if (model.nrm_q[port].size() > 0
                     && same_bytes(frame.raw, model.nrm_q[port][0].data)) begin
          entry = model.nrm_q[port].pop_front();
        end else if (model.exp_q[port].size() > 0 && model.exp_q[port][0].optional) begin
          void'(model.exp_q[port].pop_front());
        end else if (model.nrm_q[port].size() > 0 && model.nrm_q[port][0].optional) begin
          void'(model.nrm_q[port].pop_front());
        end else begin
          fail($sformatf("%s: unexpected local frame of %0d bytes %s%s", where, frame.raw.size(),
                         hex_of(frame.raw, 40), frame.tx_er_seen ? " with TX_ER" : ""));
          if (model.exp_q[port].size() > 0) begin
            $display("  oldest express: %s %s", model.exp_q[port][0].what,
                     hex_of(model.exp_q[port][0].data, 40));
          end
          if (model.nrm_q[port].size() > 0) begin
            $display("  oldest normal: %s %s", model.nrm_q[port][0].what,
                     hex_of(model.nrm_q[port][0].data, 40));
          end
          return;
        end
      end
      check(!frame.tx_er_seen, $sformatf("%s: %s sent with TX_ER", where, entry.what));
      entry.sent  = 1;
      entry.t_en  = frame.t_en;
      entry.t_sfd = frame.t_sfd;
      entry.t_end = frame.t_end;
      entry.t_ready = entry.host_item.t_last + 60.0;
      sent_local++;
      if (entry.kind == KIND_EXP) begin
        realtime from;
        int      forwarded;
        int      normal;
        from      = entry.t_ready > last_exp_start ? entry.t_ready : last_exp_start;
        forwarded = starts_between(KIND_FWD, from, frame.t_en);
        normal    = starts_between(KIND_NRM, from, frame.t_en);
        if (forwarded > 0) exp_waited++;
        check(forwarded <= 1 && normal == 0, $sformatf(
              "%s: %s waited for %0d forwarded and %0d normal frames", where, entry.what,
              forwarded, normal));
        last_exp_start = frame.t_en;
      end
      start_kind.push_back(entry.kind);
      start_time.push_back(frame.t_en);
      if (entry.ts_req) begin
        stamp_t.push_back(frame.t_sfd);
        stamp_tag.push_back(entry.ts_tag);
      end
      model.local_sent(entry);
      if (measure_local) begin
        real latency;
        latency = frame.t_sfd - entry.host_item.t_last;
        local_measured++;
        if (latency > worst_local_ns) worst_local_ns = latency;
        check(latency <= LOCAL_BOUND_NS, $sformatf(
              "%s: last host beat to SFD %0.1f ns, bound %0.0f ns", entry.what, latency,
              LOCAL_BOUND_NS));
      end
    endfunction

    function int pending();
      return model.pending_tx(port);
    endfunction

    function void report_pending();
      int shown;
      shown = 0;
      foreach (orphans[index]) begin
        fail($sformatf("%s: unexpected forwarded frame of %0d bytes with TX_ER: %s",
                       orphan_where[index], orphans[index].raw.size(),
                       hex_of(orphans[index].raw, 40)));
      end
      orphans.delete();
      orphan_where.delete();
      for (int index = 0; index < model.fwd_q[port].size(); index++) begin
        hsr_tx_expect entry;
        entry = model.fwd_q[port][index];
        if (entry.sent || entry.skipped) continue;
        if (skip(entry)) continue;
        if (shown++ < 8) fail($sformatf("expected on port %s, never sent: %s, %0d bytes %s",
                                        port_name(port), entry.what, entry.data.size(),
                                        hex_of(entry.data, 32)));
      end
      for (int index = 0; index < model.exp_q[port].size(); index++) begin
        if (model.exp_q[port][index].optional) continue;
        if (shown++ < 8) fail($sformatf("expected, never sent: %s", model.exp_q[port][index].what));
      end
      for (int index = 0; index < model.nrm_q[port].size(); index++) begin
        if (model.nrm_q[port][index].optional) continue;
        if (shown++ < 8) fail($sformatf("expected, never sent: %s", model.nrm_q[port][index].what));
      end
      model.exp_q[port].delete();
      model.nrm_q[port].delete();
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard of AXI4-Stream RX
  // ===========================================================================

  // Matches each host packet against the model's deliveries in verdict order.
  // Frames that ended within the ambiguity window may come in either order,
  // and a duplicate pair that ended within it may be delivered from either
  // port.
  class hsr_host_scoreboard extends host_listener;
    hsr_model model;
    int       matched;
    int       cut;
    int       beat_port;
    real      worst_stamp_ns;
    int       stamps_checked;
    bit       stamp_check;
    int       delivered[logic [63:0]];

    function new(hsr_model model);
      this.model       = model;
      this.stamp_check = 1;
    endfunction

    function bytes_t packet_bytes(host_packet packet);
      bytes_t data;
      for (int word = 4; word < packet.words.size(); word++) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (word < packet.words.size() - 1 || packet.last_keep[lane]) begin
            data.push_back(packet.words[word][8*lane+:8]);
          end
        end
      end
      return data;
    endfunction

    virtual function void host_beat(logic [31:0] data, bit first, bit last);
      if (first) beat_port = data[16];
      model.ring_words[beat_port]--;
      if (last) model.ring_frames[beat_port]--;
    endfunction

    virtual function void host_frame(host_packet packet);
      logic           [31:0] header[4];
      bytes_t                data;
      int                    chosen;
      bit                    as_other;
      realtime               horizon;
      hsr_host_expect        entry;
      logic           [31:0] want  [4];
      real                   want_stamp;
      real                   error_ns;
      logic           [ 3:0] want_keep;

      if (packet.words.size() < 5) begin
        fail($sformatf("host packet of %0d words", packet.words.size()));
        return;
      end
      for (int index = 0; index < 4; index++) header[index] = packet.words[index];
      data = packet_bytes(packet);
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

      chosen   = -1;
      as_other = 0;
      if (model.host_q.size() > 0) begin
        horizon = model.host_q[0].t_end + model.ambiguity_ns;
        foreach (model.host_q[index]) begin
          hsr_host_expect candidate;
          candidate = model.host_q[index];
          if (candidate.t_end > horizon) break;
          if (candidate.header[1] != header[1]) continue;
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
        fail($sformatf("unexpected host frame: header %08x %08x, %0d bytes %s", header[0],
                       header[1], data.size(), hex_of(data, 32)));
        if (model.host_q.size() > 0) begin
          entry = model.host_q[0];
          $display("  oldest expected: %s, header %08x %08x, %0d bytes %s", entry.what,
                   entry.header[0], entry.header[1], entry.data.size(), hex_of(entry.data, 32));
        end
        return;
      end

      entry = model.host_q[chosen];
      model.host_q.delete(chosen);
      matched++;
      if (as_other) begin
        model.bump("DELIVERED", entry.port, -1);
        model.bump("HOST_DUP", entry.port);
        model.bump("DELIVERED", 1 - entry.port);
        model.bump("HOST_DUP", 1 - entry.port, -1);
      end
      want       = as_other ? entry.other_header : entry.header;
      want_stamp = as_other ? entry.other_stamp_ns : entry.stamp_ns;
      check(header[0] == want[0], $sformatf(
            "%s: host header word 0 %08x, expected %08x", entry.what, header[0], want[0]));
      check(header[1] == want[1], $sformatf(
            "%s: host header word 1 %08x, expected %08x", entry.what, header[1], want[1]));
      check(header[2][31:30] == 2'b00 && header[2][29:0] < 30'd1_000_000_000, $sformatf(
            "%s: stamp nanoseconds word %08x", entry.what, header[2]));
      error_ns = real'(longint'(header[3]) * 64'd1_000_000_000 + longint'(header[2][29:0]))
          - want_stamp;
      if (stamp_check) begin
        stamps_checked++;
        if ((error_ns < 0 ? -error_ns : error_ns) > worst_stamp_ns) begin
          worst_stamp_ns = error_ns < 0 ? -error_ns : error_ns;
        end
        check(error_ns <= STAMP_BOUND_NS && error_ns >= -STAMP_BOUND_NS, $sformatf(
              "%s: ingress stamp off by %0.3f ns", entry.what, error_ns));
      end

      // each (source, sequence) of a tagged frame once
      if (!header[0][17]) begin
        logic [63:0] key;
        key = {get48(data, 6), header[1][15:0]};
        if (delivered.exists(key)) delivered[key]++;
        else delivered[key] = 1;
      end
    endfunction

    virtual function void host_cut(host_packet packet);
      cut++;
    endfunction

    function int pending();
      return model.host_q.size();
    endfunction

    function void report_pending();
      foreach (model.host_q[index]) begin
        hsr_host_expect entry;
        entry = model.host_q[index];
        fail($sformatf("expected host frame never arrived: %s, header %08x %08x, %0d bytes",
                       entry.what, entry.header[0], entry.header[1], entry.data.size()));
        if (index >= 7) break;
      end
      model.host_q.delete();
    endfunction
  endclass

  // ===========================================================================
  // Ring model
  // ===========================================================================

  // The rest of the ring. What the node sends on port X arrives on port 1-X
  // after delay[X], as carried through every other node, unless one of them
  // takes it off: a frame to a ring node's unicast MAC is consumed there, a
  // frame of a ring node still in the ring is removed by its source, and a
  // stomped or bad frame is dropped by the next node. A ring node sends both
  // copies of a frame: the one from its port A arrives on the node's port B
  // (LanId 0), the one from its port B on port A (LanId 1).
  //
  //   closed          the ring carries frames around
  //   link_up[x]      the link at the node's port x carries frames
  //   link_down_at_node[x]  the break is at the node: its transmit clock stops
  //   delay_ns[x]     from the SFD sent on port x to the SFD back on 1-x
  //   add_node(mac) / leave(mac)   ring nodes, and a node that left
  //   send(...)       one frame of a ring node, both copies
  //   stomps_seen[x]  stomped frames the next node saw on port x
  class hsr_ring extends tx_listener;
    hsr_model      model;
    gmii_rx_driver rx[2];
    bit            closed;
    bit            link_up    [2];
    bit            link_down_at_node[2];  // the port's transmit clock is stopped
    real           delay_ns   [2];
    bit            present[logic [47:0]];
    int            next_seq[logic [47:0]];
    int            carried    [2];
    int            consumed;
    int            removed;
    int            stomps_seen[2];
    int            bad_seen   [2];
    int            lost       [2];
    int            own_carried[2];

    function new(hsr_model model, gmii_rx_driver rx_a, gmii_rx_driver rx_b);
      this.model = model;
      rx[0]      = rx_a;
      rx[1]      = rx_b;
      closed     = 1;
      link_up    = '{1, 1};
      delay_ns   = '{4000.0, 4000.0};
    endfunction

    // Queues a frame on a receive driver in the order of the moments it may
    // start, so a frame carried around the ring does not hold back frames
    // due before it.
    function void enqueue(int port, gmii_rx_item item);
      int position;
      if (item.not_before < $realtime) item.not_before = $realtime;
      item.port = port;
      item.id   = rx[port].next_id++;
      position  = rx[port].pending.size();
      while (position > 0 && rx[port].pending[position-1].not_before > item.not_before) position--;
      rx[port].pending.insert(position, item);
    endfunction

    function void add_node(logic [47:0] mac, int first_seq = 0);
      present[mac]  = 1;
      next_seq[mac] = first_seq;
    endfunction

    function void leave(logic [47:0] mac);
      present[mac] = 0;
    endfunction

    function bit in_ring(logic [47:0] mac);
      return present.exists(mac) && present[mac];
    endfunction

    virtual function void tx_frame(gmii_tx_frame frame);
      hsr_tx_frame sent;
      $cast(sent, frame);
      carry(sent);
    endfunction

    function void carry(hsr_tx_frame frame);
      gmii_rx_item item;
      logic [47:0] destination;
      logic [47:0] source;
      int          port;
      port = frame.port;
      if (frame.fragment) return;
      if (frame.tx_er_seen) begin
        stomps_seen[port]++;
        return;
      end
      if (!frame.fcs_good) begin
        bad_seen[port]++;
        return;
      end
      if (!closed || !link_up[port] || !link_up[1-port]) begin
        lost[port]++;
        return;
      end
      destination = get48(frame.raw, 0);
      source      = get48(frame.raw, 6);
      if (!destination[40] && in_ring(destination)) begin
        consumed++;
        return;
      end
      if (in_ring(source)) begin
        removed++;
        return;
      end
      if (source == model.settings.own_mac) own_carried[port]++;
      item            = new();
      item.data       = frame.raw;
      item.tag        = $sformatf("carried from %s", port_name(port));
      item.not_before = frame.t_sfd + delay_ns[port] - 8.0 * BYTE_NS;
      enqueue(1 - port, item);
      carried[port]++;
    endfunction

    // One frame of a ring node: the copy of its port B arrives on port A at
    // 'at_a', the copy of its port A on port B at 'at_b' (absolute times).
    function void send(logic [47:0] source, logic [47:0] destination, int size, realtime at_a,
                       realtime at_b, bit with_vlan = 0, int seq = -1, bit copy_a = 1,
                       bit copy_b = 1, string tag = "");
      gmii_rx_item item;
      logic [15:0] number;
      if (!next_seq.exists(source)) add_node(source);
      number = seq >= 0 ? 16'(seq) : 16'(next_seq[source]);
      next_seq[source] = (int'(number) + 1) % 65536;
      if (copy_a && link_up[0]) begin
        item            = new();
        item.data       = hsr_tagged_frame(destination, source, number, size, 1, 0, with_vlan);
        item.tag        = $sformatf("%s %012x seq %0d via B", tag, source, number);
        item.not_before = at_a;
        enqueue(0, item);
      end
      if (copy_b && link_up[1]) begin
        item            = new();
        item.data       = hsr_tagged_frame(destination, source, number, size, 0, 0, with_vlan);
        item.tag        = $sformatf("%s %012x seq %0d via A", tag, source, number);
        item.not_before = at_b;
        enqueue(1, item);
      end
    endfunction
  endclass

endpackage
