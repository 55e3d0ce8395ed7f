// =============================================================================
// tbr_tb_pkg.sv : testbench frames, bus agents and capture files
// =============================================================================

package tbr_tb_pkg;

  timeunit 1ns; timeprecision 1fs;

  typedef logic [7:0] bytes_t[$];

  // ===========================================================================
  // Checks and counts
  // ===========================================================================

  int unsigned checks_done;
  int unsigned errors_seen;

  function automatic void check(bit condition, string what);
    checks_done++;
    if (!condition) begin
      errors_seen++;
      $error("[%0.3f ns] CHECK FAILED: %s", $realtime, what);
    end
  endfunction

  function automatic void fail(string what);
    errors_seen++;
    $error("[%0.3f ns] %s", $realtime, what);
  endfunction

  // ===========================================================================
  // Counter probes
  // ===========================================================================

  // The probes bound by dv/tb/tbr_count_probe.sv stamp the core edge that ends
  // each cycle of a counter event, a counter clear or a DD request. Tests use
  // the stamps only to place a write in time, never as an expected value.
  localparam int PROBE_REGS = 0;
  localparam int PROBE_DD = 1;
  localparam int PROBE_GSUB = 2;
  localparam int PROBE_TX = 3;
  localparam int PROBE_DD_REQ = 4;
  localparam int PROBE_N = 5;
  localparam int PROBE_W = 32;

  realtime     probe_event_at[PROBE_N][PROBE_W];
  realtime     probe_clear_at[PROBE_N][PROBE_W];
  int unsigned probe_meets   [PROBE_N][PROBE_W];

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  // xorshift64* so that a run depends only on its seed, not on process order
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned next32();
      longint unsigned value;
      value = next64();
      return value[63:32];
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next32() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function real uniform();
      return real'(next32()) / 4294967296.0;
    endfunction
  endclass

  tb_rng rng;

  // ===========================================================================
  // Ethernet helpers
  // ===========================================================================

  localparam int ETH_HEADER_BYTES = 14;

  // reflected CRC-32 of IEEE 802.3, one bit at a time
  function automatic logic [31:0] crc32(bytes_t data, int first = 0, int count = -1);
    /*verilator no_inline_task*/
    logic [31:0] crc;
    int          last;
    crc  = 32'hFFFF_FFFF;
    last = (count < 0) ? data.size() : first + count;
    for (int index = first; index < last; index++) begin
      crc = crc ^ {24'h0, data[index]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic bytes_t append_fcs(bytes_t frame);
    /*verilator no_inline_task*/
    logic   [31:0] fcs;
    bytes_t        result;
    result = frame;
    fcs    = crc32(frame);
    for (int index = 0; index < 4; index++) result.push_back(fcs[8*index+:8]);
    return result;
  endfunction

  function automatic bit fcs_ok(bytes_t frame);
    /*verilator no_inline_task*/
    logic [31:0] fcs;
    if (frame.size() < 5) return 0;
    fcs = crc32(frame, 0, frame.size() - 4);
    for (int index = 0; index < 4; index++) begin
      if (frame[frame.size()-4+index] !== fcs[8*index+:8]) return 0;
    end
    return 1;
  endfunction

  function automatic bytes_t strip(bytes_t frame, int tail);
    /*verilator no_inline_task*/
    bytes_t result;
    for (int index = 0; index < frame.size() - tail; index++) result.push_back(frame[index]);
    return result;
  endfunction

  function automatic logic [47:0] get48(bytes_t frame, int offset);
    /*verilator no_inline_task*/
    logic [47:0] value;
    value = '0;
    for (int index = 0; index < 6; index++) begin
      if (offset + index < frame.size()) value = {value[39:0], frame[offset+index]};
      else value = {value[39:0], 8'h00};
    end
    return value;
  endfunction

  function automatic logic [15:0] get16(bytes_t frame, int offset);
    /*verilator no_inline_task*/
    logic [15:0] value;
    value[15:8] = (offset < frame.size()) ? frame[offset] : 8'h00;
    value[7:0]  = (offset + 1 < frame.size()) ? frame[offset+1] : 8'h00;
    return value;
  endfunction

  function automatic void put48(ref bytes_t frame, input int offset, input logic [47:0] value);
    /*verilator no_inline_task*/
    for (int index = 0; index < 6; index++) frame[offset+index] = value[47-8*index-:8];
  endfunction

  function automatic void put16(ref bytes_t frame, input int offset, input logic [15:0] value);
    /*verilator no_inline_task*/
    frame[offset]   = value[15:8];
    frame[offset+1] = value[7:0];
  endfunction

  function automatic bit same_bytes(bytes_t left, bytes_t right);
    /*verilator no_inline_task*/
    if (left.size() != right.size()) return 0;
    foreach (left[index]) if (left[index] !== right[index]) return 0;
    return 1;
  endfunction

  function automatic string hex_of(bytes_t data, int limit = 64);
    /*verilator no_inline_task*/
    string text;
    text = "";
    for (int index = 0; index < data.size() && index < limit; index++) begin
      text = {text, $sformatf("%02x", data[index])};
    end
    if (data.size() > limit) text = {text, "..."};
    return text;
  endfunction

  // ===========================================================================
  // Frame builders
  // ===========================================================================

  // plain Ethernet frame without FCS, payload filled from a counter
  function automatic bytes_t ethernet(logic [47:0] destination, logic [47:0] source,
                                      logic [15:0] ethertype, int payload_size,
                                      logic [7:0] fill = 8'h00);
    /*verilator no_inline_task*/
    bytes_t frame;
    for (int index = 0; index < 14 + payload_size; index++) frame.push_back(8'h00);
    put48(frame, 0, destination);
    put48(frame, 6, source);
    put16(frame, 12, ethertype);
    for (int index = 0; index < payload_size; index++) frame[14+index] = fill + 8'(index);
    return frame;
  endfunction

  // size of the LSDU: from behind the Ethertype, or behind the tag of a
  // tagged frame, through the RCT
  function automatic int lsdu_size(bytes_t frame_with_rct);
    /*verilator no_inline_task*/
    return frame_with_rct.size() - ((get16(frame_with_rct, 12) == 16'h8100) ? 18 : 14);
  endfunction

  // appends pad to 60 bytes and the RCT; the result has no FCS
  function automatic bytes_t add_rct(bytes_t frame, logic [15:0] seq, logic [3:0] lan_id);
    /*verilator no_inline_task*/
    bytes_t result;
    int     size;
    result = frame;
    while (result.size() + 6 < 60) result.push_back(8'h00);
    for (int index = 0; index < 6; index++) result.push_back(8'h00);
    size           = result.size();
    result[size-6] = seq[15:8];
    result[size-5] = seq[7:0];
    result[size-4] = {lan_id, 4'(lsdu_size(result) >> 8)};
    result[size-3] = 8'(lsdu_size(result));
    result[size-2] = 8'h88;
    result[size-1] = 8'hFB;
    return result;
  endfunction

  // changes the sequence and LanId of a frame that carries an RCT and an FCS
  function automatic bytes_t retag(bytes_t frame, logic [15:0] seq, logic [3:0] lan_id);
    /*verilator no_inline_task*/
    bytes_t result;
    int     size;
    result         = strip(frame, 4);
    size           = result.size();
    result[size-6] = seq[15:8];
    result[size-5] = seq[7:0];
    result[size-4] = {lan_id, result[size-4][3:0]};
    return append_fcs(result);
  endfunction

  function automatic bytes_t with_source(bytes_t frame, logic [47:0] source);
    /*verilator no_inline_task*/
    bytes_t result;
    result = strip(frame, 4);
    put48(result, 6, source);
    return append_fcs(result);
  endfunction

  // ===========================================================================
  // Frame case files
  // ===========================================================================

  // A case file holds blocks of 'frame NAME', hex bytes and 'end'. Lines that
  // start with '#' are comments.
  class frame_library;
    bytes_t frames[string];
    string  names          [$];
    int     meta[string];

    function void load(string path);
      int     fd;
      int     status;
      string  token;
      string  line;
      string  name;
      bytes_t data;
      int     value;
      bit     in_frame;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        $fatal(1, "cannot open frame case file %s", path);
      end
      in_frame = 0;
      forever begin
        status = $fscanf(fd, "%s", token);
        if (status != 1) break;
        if (token.substr(0, 0) == "#") begin
          status = $fgets(line, fd);
          continue;
        end
        if (!in_frame && token == "meta") begin
          string key;
          status = $fscanf(fd, "%s %s %d", name, key, value);
          if (status != 3) $fatal(1, "%s: bad meta line", path);
          meta[{name, ".", key}] = value;
          continue;
        end
        if (!in_frame) begin
          if (token != "frame") $fatal(1, "%s: unexpected token %s", path, token);
          status = $fscanf(fd, "%s", name);
          if (status != 1) $fatal(1, "%s: frame without a name", path);
          data.delete();
          in_frame = 1;
        end else if (token == "end") begin
          frames[name] = data;
          names.push_back(name);
          in_frame = 0;
        end else begin
          status = $sscanf(token, "%h", value);
          if (status != 1 || token.len() != 2)
            $fatal(1, "%s: bad byte %s in %s", path, token, name);
          data.push_back(value[7:0]);
        end
      end
      $fclose(fd);
      if (in_frame) $fatal(1, "%s: frame %s has no end", path, name);
    endfunction

    function bit has_meta(string name, string key);
      return meta.exists({name, ".", key});
    endfunction

    function int get_meta(string name, string key);
      if (!meta.exists({name, ".", key})) $fatal(1, "no value %s of frame case %s", key, name);
      return meta[{name, ".", key}];
    endfunction

    function bytes_t get(string name);
      if (!frames.exists(name)) $fatal(1, "no frame case named %s", name);
      return frames[name];
    endfunction

    function bit has(string name);
      return frames.exists(name);
    endfunction
  endclass

  // ===========================================================================
  // Capture file
  // ===========================================================================

  // classic pcap with nanosecond stamps, Ethernet link type, FCS left off
  class pcap_writer;
    int fd;
    int records;

    function new(string path);
      fd = $fopen(path, "wb");
      if (fd == 0) $fatal(1, "cannot create capture file %s", path);
      put32(32'hA1B2_3C4D);
      put16le(16'd2);
      put16le(16'd4);
      put32(32'd0);
      put32(32'd0);
      put32(32'd65535);
      put32(32'd1);
      records = 0;
    endfunction

    function void put32(logic [31:0] value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    function void put16le(logic [15:0] value);
      $fwrite(fd, "%c%c", value[7:0], value[15:8]);
    endfunction

    function void write(realtime stamp, bytes_t frame);
      longint unsigned nanoseconds;
      nanoseconds = longint'(stamp);
      put32(32'(nanoseconds / 64'd1_000_000_000));
      put32(32'(nanoseconds % 64'd1_000_000_000));
      put32(frame.size());
      put32(frame.size());
      foreach (frame[index]) $fwrite(fd, "%c", frame[index]);
      records++;
    endfunction

    function void close();
      $fclose(fd);
    endfunction
  endclass

  // ===========================================================================
  // GMII receive driver
  // ===========================================================================

  class gmii_rx_item;
    int id;
    int port;
    string tag;
    bytes_t data;  // destination MAC through FCS
    int preamble = 7;  // 0x55 bytes before the SFD
    int ifg = 12;  // idle byte times after the frame
    int er_at = -1;  // first data byte with rx_er high
    int er_len = 1;
    realtime t_start;
    realtime t_sfd;  // rx clock edge that samples the SFD
    realtime t_end;  // rx clock edge that samples the last byte
    bit started;
    bit done;
    bit reset_hit;  // receive reset seen low while the frame was on the wire
    int reset_byte;  // first data byte driven in reset, -1 for the preamble
    bit bad_preamble;  // one preamble byte is 0x5A, so the burst is ignored
    bit er_preamble;  // rx_er high on the last preamble byte, so the burst is ignored
    realtime not_before;  // the preamble starts at the first falling edge from here

    function new();
      reset_byte = -2;
    endfunction
  endclass

  virtual class rx_listener;
    pure virtual function void frame_end(gmii_rx_item item);
  endclass

  class gmii_rx_driver;
    virtual tbr_gmii_rx_if vif;
    int                    port;
    rx_listener            listener;
    gmii_rx_item           pending  [$];
    gmii_rx_item           current;
    int                    sent;
    int                    next_id;

    function new(virtual tbr_gmii_rx_if vif, int port);
      this.vif  = vif;
      this.port = port;
    endfunction

    function gmii_rx_item queue_frame(bytes_t data, int preamble = 7, int ifg = 12,
                                      string tag = "");
      gmii_rx_item item;
      item          = new();
      item.id       = next_id++;
      item.port     = port;
      item.data     = data;
      item.preamble = preamble;
      item.ifg      = ifg;
      item.tag      = tag;
      pending.push_back(item);
      return item;
    endfunction

    function void push(gmii_rx_item item);
      item.port = port;
      item.id   = next_id++;
      pending.push_back(item);
    endfunction

    function bit idle();
      return pending.size() == 0 && current == null;
    endfunction

    // data changes on the falling edge, so the DUT's rising edge never races it
    task run();
      vif.rxd   = 8'h00;
      vif.rx_dv = 1'b0;
      vif.rx_er = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (pending.size() == 0 || pending[0].not_before > $realtime) continue;
        send(pending.pop_front());
      end
    endtask

    task send(gmii_rx_item item);
      current      = item;
      item.started = 1;
      item.t_start = $realtime;
      for (int index = 0; index < item.preamble; index++) begin
        drive((item.bad_preamble && index == 0) ? 8'h5A : 8'h55, 1'b1,
              item.er_preamble && index == item.preamble - 1, item, -1);
        @(negedge vif.clk);
      end
      drive(8'hD5, 1'b1, 1'b0, item, -1);
      @(posedge vif.clk);
      item.t_sfd = $realtime;
      @(negedge vif.clk);
      for (int index = 0; index < item.data.size(); index++) begin
        drive(item.data[index], 1'b1,
              item.er_at >= 0 && index >= item.er_at && index < item.er_at + item.er_len, item,
              index);
        if (index == item.data.size() - 1) begin
          @(posedge vif.clk);
          item.t_end = $realtime;
          if (vif.rst_n !== 1'b1) item.reset_hit = 1;
        end
        @(negedge vif.clk);
      end
      drive(8'h00, 1'b0, 1'b0, null, 0);
      item.done = 1;
      sent++;
      current = null;
      if (listener != null) listener.frame_end(item);
      for (int index = 1; index < item.ifg; index++) @(negedge vif.clk);
    endtask

    function void drive(logic [7:0] data, logic dv, logic er, gmii_rx_item item, int index);
      vif.rxd   = data;
      vif.rx_dv = dv;
      vif.rx_er = er;
      if (item != null && vif.rst_n !== 1'b1) begin
        if (!item.reset_hit) item.reset_byte = index;
        item.reset_hit = 1;
      end
    endfunction
  endclass

  // ===========================================================================
  // GMII transmit monitor
  // ===========================================================================

  class gmii_tx_frame;
    int      port;
    bytes_t  data;  // destination MAC through the end, FCS removed
    bytes_t  raw;  // bytes after the SFD, FCS included
    int      preamble;  // 0x55 bytes before the SFD
    realtime t_en;  // edge that launches the first preamble byte
    realtime t_sfd;  // edge that launches the SFD
    realtime t_end;
    bit      fcs_good;
    bit      tx_er_seen;
    bit      fragment;  // burst ended without an SFD or a whole frame
  endclass

  virtual class tx_listener;
    pure virtual function void tx_frame(gmii_tx_frame frame);

    // the SFD of 'frame' was launched; the rest of the frame is still to come
    virtual function void tx_sfd(gmii_tx_frame frame);
    endfunction
  endclass

  class gmii_tx_monitor;
    virtual tbr_gmii_tx_if vif;
    int                    port;
    real                   half_period;
    pcap_writer            pcap;
    tx_listener            listener;
    gmii_tx_frame          frames      [$];
    int                    count;
    int                    fragments;

    function new(virtual tbr_gmii_tx_if vif, int port, real half_period);
      this.vif         = vif;
      this.port        = port;
      this.half_period = half_period;
    endfunction

    // Samples on the falling edge, where the DUT's outputs are settled, and
    // stamps each byte with the rising edge before it, which launched it.
    task run();
      gmii_tx_frame frame;
      bit           in_burst;
      bit           after_sfd;
      realtime      edge_time;
      in_burst = 0;
      forever begin
        @(negedge vif.clk);
        edge_time = $realtime - half_period;
        if (vif.tx_en === 1'b1) begin
          if (!in_burst) begin
            frame      = new();
            frame.port = port;
            frame.t_en = edge_time;
            in_burst   = 1;
            after_sfd  = 0;
          end
          if (vif.tx_er === 1'b1) frame.tx_er_seen = 1;
          if (after_sfd) frame.raw.push_back(vif.txd);
          else if (vif.txd === 8'hD5 && frame.preamble > 0) begin
            after_sfd   = 1;
            frame.t_sfd = edge_time;
            if (listener != null) listener.tx_sfd(frame);
          end else if (vif.txd === 8'h55) frame.preamble++;
          else begin
            fail($sformatf("LAN %0d: byte %02x in the preamble", port, vif.txd));
          end
        end else if (in_burst) begin
          in_burst    = 0;
          frame.t_end = edge_time;
          finish(frame, after_sfd);
        end
      end
    endtask

    function void finish(gmii_tx_frame frame, bit had_sfd);
      if (!had_sfd || frame.raw.size() < 5) begin
        frame.fragment = 1;
        fragments++;
      end else begin
        frame.fcs_good = fcs_ok(frame.raw);
        frame.data     = strip(frame.raw, 4);
        // a burst cut before the end of its MAC header is no frame for the capture
        if (pcap != null && frame.data.size() >= ETH_HEADER_BYTES) pcap.write(frame.t_sfd, frame.data);
      end
      count++;
      frames.push_back(frame);
      if (listener != null) listener.tx_frame(frame);
    endfunction
  endclass

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  class axil_master;
    virtual tbr_axil_if vif;
    int                 max_delay;
    bit                 write_busy;
    bit                 read_busy;
    int                 timeout_cycles;

    function new(virtual tbr_axil_if vif);
      this.vif            = vif;
      this.max_delay      = 3;
      this.timeout_cycles = 20000;
    endfunction

    task init();
      vif.awvalid <= 1'b0;
      vif.awaddr  <= '0;
      vif.wvalid  <= 1'b0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.araddr  <= '0;
      vif.rready  <= 1'b0;
    endtask

    function int delay();
      if (max_delay <= 0) return 0;
      if (rng.chance(40)) return 0;
      return rng.range(0, max_delay);
    endfunction

    // Waits for a handshake sampled on a rising edge. The caller has driven
    // valid or ready with a nonblocking assignment on that edge.
    task wait_handshake(ref logic valid_or_ready, input string what);
      int cycles;
      cycles = 0;
      do begin
        @(posedge vif.clk);
        cycles++;
        if (cycles > timeout_cycles)
          $fatal(1, "AXI4-Lite %s: no handshake in %0d cycles", what, cycles);
      end while (valid_or_ready !== 1'b1);
    endtask

    task write(input logic [19:0] address, input logic [31:0] data, output logic [1:0] response,
               input logic [3:0] strobe = 4'hF, input bit no_delay = 0);
      int address_delay;
      int data_delay;
      int response_delay;
      while (write_busy) @(posedge vif.clk);
      write_busy     = 1;
      address_delay  = no_delay ? 0 : delay();
      data_delay     = no_delay ? 0 : delay();
      response_delay = no_delay ? 0 : delay();
      fork
        begin
          repeat (address_delay) @(posedge vif.clk);
          vif.awvalid <= 1'b1;
          vif.awaddr  <= address;
          wait_handshake(vif.awready, "write address");
          vif.awvalid <= 1'b0;
        end
        begin
          repeat (data_delay) @(posedge vif.clk);
          vif.wvalid <= 1'b1;
          vif.wdata  <= data;
          vif.wstrb  <= strobe;
          wait_handshake(vif.wready, "write data");
          vif.wvalid <= 1'b0;
        end
      join
      repeat (response_delay) @(posedge vif.clk);
      vif.bready <= 1'b1;
      wait_handshake(vif.bvalid, "write response");
      response = vif.bresp;
      vif.bready <= 1'b0;
      write_busy = 0;
    endtask

    task read(input logic [19:0] address, output logic [31:0] data, output logic [1:0] response,
              input bit no_delay = 0);
      int address_delay;
      int response_delay;
      while (read_busy) @(posedge vif.clk);
      read_busy      = 1;
      address_delay  = no_delay ? 0 : delay();
      response_delay = no_delay ? 0 : delay();
      repeat (address_delay) @(posedge vif.clk);
      vif.arvalid <= 1'b1;
      vif.araddr  <= address;
      wait_handshake(vif.arready, "read address");
      vif.arvalid <= 1'b0;
      repeat (response_delay) @(posedge vif.clk);
      vif.rready <= 1'b1;
      wait_handshake(vif.rvalid, "read data");
      data     = vif.rdata;
      response = vif.rresp;
      vif.rready <= 1'b0;
      read_busy = 0;
    endtask
  endclass

  // ===========================================================================
  // AXI4-Stream receive sink
  // ===========================================================================

  class host_packet;
    logic    [31:0] words     [$];
    logic    [ 3:0] last_keep;
    realtime        t_first;
    realtime        t_last;
  endclass

  virtual class host_listener;
    pure virtual function void host_beat(logic [31:0] data, bit first, bit last);
    pure virtual function void host_frame(host_packet packet);
    pure virtual function void host_cut(host_packet packet);
  endclass

  class axis_sink;
    virtual tbr_axis_if vif;
    host_listener       listener;
    int                 ready_percent;
    bit                 hold;
    int                 packets;
    host_packet         partial;

    function new(virtual tbr_axis_if vif);
      this.vif           = vif;
      this.ready_percent = 100;
    endfunction

    task run();
      logic        held_valid;
      logic [31:0] held_data;
      logic [ 3:0] held_keep;
      logic        held_last;
      vif.tready <= 1'b0;
      held_valid = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          if (partial != null && listener != null) listener.host_cut(partial);
          partial    = null;
          held_valid = 0;
          vif.tready <= 1'b0;
          continue;
        end

        // a held beat must not change until taken
        if (held_valid) begin
          check(vif.tvalid === 1'b1, "AXI4-Stream RX: tvalid dropped before tready");
          check(vif.tdata === held_data && vif.tkeep === held_keep && vif.tlast === held_last,
                "AXI4-Stream RX: beat changed while waiting for tready");
        end
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          if (partial == null) begin
            partial         = new();
            partial.t_first = $realtime;
          end
          partial.words.push_back(vif.tdata);
          if (listener != null)
            listener.host_beat(vif.tdata, partial.words.size() == 1, vif.tlast === 1'b1);
          if (vif.tlast === 1'b1) begin
            partial.last_keep = vif.tkeep;
            partial.t_last    = $realtime;
            packets++;
            if (listener != null) listener.host_frame(partial);
            partial = null;
          end else begin
            check(vif.tkeep === 4'hF, "AXI4-Stream RX: tkeep not 0xF before the last beat");
          end
          held_valid = 0;
        end else if (vif.tvalid === 1'b1) begin
          held_valid = 1;
          held_data  = vif.tdata;
          held_keep  = vif.tkeep;
          held_last  = vif.tlast;
        end else begin
          held_valid = 0;
        end
        vif.tready <= !hold && rng.chance(ready_percent);
      end
    endtask
  endclass

  // ===========================================================================
  // AXI4-Stream transmit source
  // ===========================================================================

  class host_tx_item;
    bytes_t         data;  // destination MAC through the payload, no FCS
    logic    [11:0] user;
    realtime        t_first;
    realtime        t_last;
    bit             done;
  endclass

  class axis_source;
    virtual tbr_axis_if vif;
    host_tx_item        pending     [$];
    host_tx_item        current;
    int                 gap_percent;
    int                 sent;

    function new(virtual tbr_axis_if vif);
      this.vif         = vif;
      this.gap_percent = 20;
    endfunction

    function host_tx_item queue_frame(bytes_t data, logic [11:0] user);
      host_tx_item item;
      item      = new();
      item.data = data;
      item.user = user;
      pending.push_back(item);
      return item;
    endfunction

    task run();
      host_tx_item item;
      int          beats;
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tlast  <= 1'b0;
      vif.tuser  <= '0;
      forever begin
        @(posedge vif.clk);
        if (pending.size() == 0 || vif.rst_n !== 1'b1) continue;
        item    = pending.pop_front();
        current = item;
        beats   = (item.data.size() + 3) / 4;
        for (int beat = 0; beat < beats; beat++) begin
          logic [31:0] word;
          logic [ 3:0] keep;
          while (rng.chance(
              gap_percent
          )) begin
            vif.tvalid <= 1'b0;
            @(posedge vif.clk);
          end
          word = '0;
          keep = '0;
          for (int lane = 0; lane < 4; lane++) begin
            if (4 * beat + lane < item.data.size()) begin
              word[8*lane+:8] = item.data[4*beat+lane];
              keep[lane]      = 1'b1;
            end
          end
          vif.tvalid <= 1'b1;
          vif.tdata  <= word;
          vif.tkeep  <= keep;
          vif.tlast  <= (beat == beats - 1);
          vif.tuser  <= item.user;
          do @(posedge vif.clk); while (vif.tready !== 1'b1);
          if (beat == 0) item.t_first = $realtime;
        end
        item.t_last = $realtime;
        item.done   = 1;
        sent++;
        vif.tvalid <= 1'b0;
        vif.tlast  <= 1'b0;
      end
    endtask
  endclass

endpackage
