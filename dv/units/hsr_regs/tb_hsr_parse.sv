// =============================================================================
// tb_hsr_parse.sv : unit testbench of tbr_hsr_parse
// =============================================================================

module tb_hsr_parse;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  hsr_cfg_t                      cfg;
  rx_hdr_t          [PORT_N-1:0] rx_hdr;
  rx_end_t          [PORT_N-1:0] rx_end;
  hsr_hdr_t         [PORT_N-1:0] hdr;
  hsr_end_t         [PORT_N-1:0] frame_end;
  hsr_parse_count_t [PORT_N-1:0] count;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  for (genvar port = 0; port < PORT_N; port++) begin : g_dut
    tbr_hsr_parse #(
        .PORT(port)
    ) u_parse (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_cfg  (cfg),
        .i_hdr  (rx_hdr[port]),
        .i_end  (rx_end[port]),
        .o_hdr  (hdr[port]),
        .o_end  (frame_end[port]),
        .o_count(count[port])
    );
  end

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint cycle;
  int     checks;
  int     errors;
  string  test_name;
  int     seen_class     [string];
  int     frames_checked;

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // Reference: CRC-32 in its non-reflected form
  // ===========================================================================

  // Bits enter in wire order (each byte LSB first) into a register shifted to
  // the left; the FCS value is the inverted register read bit-reversed.
  function automatic logic [31:0] fcs_of(input logic [7:0] data[], input int n);
    logic [31:0] crc;
    logic [31:0] fcs;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < n; i++) begin
      for (int b = 0; b < 8; b++) begin
        if (crc[31] ^ data[i][b]) crc = (crc << 1) ^ 32'h04C1_1DB7;
        else crc = crc << 1;
      end
    end
    for (int b = 0; b < 32; b++) fcs[b] = ~crc[31-b];
    return fcs;
  endfunction

  function automatic logic [5:0] hash_of(logic [47:0] mac);
    logic [7:0] bytes[];
    bytes = new[6];
    for (int i = 0; i < 6; i++) bytes[i] = mac[47-8*i-:8];
    return fcs_of(bytes, 6) & 32'h3F;
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  typedef struct {
    logic [47:0] dst;
    logic [47:0] src;
    bit          vlan;
    logic [15:0] tci;
    logic [15:0] ethertype;
    logic [15:0] path_lsdu;
    logic [15:0] seq;
    int          length;
    rx_status_t  status;
    int          end_delay;  // cycles from the header record to the end record
    int          gap;        // idle cycles before the header record
    string       label;
  } frame_t;

  typedef struct {
    longint           at;
    hsr_hdr_t         hdr;
    hsr_end_t         rec;
    hsr_parse_count_t count;
  } expect_t;

  frame_t frame_q[PORT_N][$];

  // header extract of the receive port, as doc/interface/gmii_rx.rst gives it
  function automatic rx_hdr_t header_of(frame_t f);
    logic [7:0] bytes[];
    rx_hdr_t    h;
    bytes = new[32];
    foreach (bytes[i]) bytes[i] = 8'h00;
    for (int i = 0; i < 6; i++) begin
      bytes[i]   = f.dst[47-8*i-:8];
      bytes[6+i] = f.src[47-8*i-:8];
    end
    if (f.vlan) begin
      {bytes[12], bytes[13]} = 16'h8100;
      {bytes[14], bytes[15]} = f.tci;
      {bytes[16], bytes[17]} = f.ethertype;
      {bytes[18], bytes[19]} = f.path_lsdu;
      {bytes[20], bytes[21]} = f.seq;
    end else begin
      {bytes[12], bytes[13]} = f.ethertype;
      {bytes[14], bytes[15]} = f.path_lsdu;
      {bytes[16], bytes[17]} = f.seq;
    end
    for (int i = 0; i < 32; i++) if (i >= f.length) bytes[i] = 8'h00;
    h          = '0;
    h.valid    = 1'b1;
    h.src      = {bytes[6], bytes[7], bytes[8], bytes[9], bytes[10], bytes[11]};
    h.key.dst  = {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]};
    h.key.vlan = {bytes[12], bytes[13]} == 16'h8100;
    if (h.key.vlan) begin
      h.key.pcp       = bytes[14][7:5];
      h.key.vid       = {bytes[14][3:0], bytes[15]};
      h.key.ethertype = {bytes[16], bytes[17]};
      h.key.payload   = {bytes[18], bytes[19], bytes[20], bytes[21]};
    end else begin
      h.key.ethertype = {bytes[12], bytes[13]};
      h.key.payload   = {bytes[14], bytes[15], bytes[16], bytes[17]};
    end
    return h;
  endfunction

  // header record from the rules of doc/hsr/parse.rst
  function automatic hsr_hdr_t expect_hdr(int port, rx_hdr_t h, hsr_cfg_t c);
    hsr_hdr_t e;
    bit       taken;
    bit       bcast;
    e         = '0;
    e.valid   = 1'b1;
    e.accept  = c.port_enable[port];
    e.has_tag = h.key.ethertype == 16'h892F;
    e.vlan    = h.key.vlan;
    e.dst     = h.key.dst;
    e.src     = h.src;
    e.group   = h.key.dst[40];
    e.own_dst = !h.key.dst[40] && (h.key.dst == c.own_mac);
    e.own_src = h.src == c.own_mac;
    e.path    = h.key.payload[31:28];
    e.lsdu    = h.key.payload[27:16];
    e.seq     = h.key.payload[15:0];
    bcast     = h.key.dst == 48'hFFFF_FFFF_FFFF;
    taken     = e.own_dst || bcast || (e.group && c.mcast_filter[hash_of(h.key.dst)]);
    e.to_host = taken && e.accept && !(e.has_tag && e.own_src);
    seen_class[$sformatf(
        "%s%s%s%s%s",
        taken?"taken " : "",
        e.group?"group " : "",
        e.has_tag?"tagged " : "",
        e.vlan?"vlan " : "",
        e.accept?"" : "disabled"
    )]++;
    return e;
  endfunction

  // end record and count events
  function automatic expect_t expect_end(hsr_hdr_t h, rx_end_t r);
    expect_t e;
    e.hdr            = h;
    e.rec            = '0;
    e.rec.valid      = 1'b1;
    e.rec.hdr        = h;
    e.rec.hdr.valid  = 1'b0;
    e.rec.good       = r.status == '0;
    e.rec.status     = r.status;
    e.rec.length     = r.length;
    e.rec.ts         = r.ts;
    e.rec.lsdu_err   = h.has_tag && (int'(h.lsdu) != int'(r.length) - 4 - 14 - (h.vlan ? 4 : 0));
    e.count          = '0;
    e.count.received = 1'b1;
    if (h.accept) begin
      e.count.crc_err     = !e.rec.good;
      e.count.own_removed = e.rec.good && h.has_tag && h.own_src;
      e.count.untagged    = e.rec.good && !h.has_tag;
      e.count.lsdu_err    = e.rec.good && e.rec.lsdu_err;
    end
    if (e.rec.lsdu_err) seen_class["lsdu_err"]++;
    if (!e.rec.good) seen_class["bad status"]++;
    return e;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // settings may change between a header and its end; the header's apply
  bit       cfg_churn;
  hsr_cfg_t cfg_next;

  for (genvar port = 0; port < PORT_N; port++) begin : g_drive
    initial begin
      frame_t  f;
      rx_hdr_t h;
      rx_end_t r;
      rx_hdr[port] = '0;
      rx_end[port] = '0;
      @(posedge rst_n);
      forever begin
        @(posedge clk);
        rx_hdr[port].valid <= 1'b0;
        rx_end[port].valid <= 1'b0;
        if (frame_q[port].size() == 0) continue;
        f = frame_q[port][0];
        repeat (f.gap) @(posedge clk);
        h         = header_of(f);
        r         = '0;
        r.valid   = 1'b1;
        r.length  = LEN_W'(f.length);
        r.status  = f.status;
        r.trailer = {$urandom, 16'($urandom)};
        r.src     = h.src;
        r.ts      = '{sec: {16'($urandom), $urandom}, ns: NS_W'($urandom % 1_000_000_000)};
        rx_hdr[port] <= h;
        if (f.end_delay != 0) begin
          @(posedge clk);
          rx_hdr[port].valid <= 1'b0;
          // other frame bytes pass the header fields while the frame runs
          rx_hdr[port].key   <= cls_key_t'({$urandom, $urandom, $urandom, $urandom});
          if (cfg_churn) cfg <= cfg_next;
          repeat (f.end_delay - 1) @(posedge clk);
        end
        rx_end[port] <= r;
        @(posedge clk);
        rx_hdr[port].valid  <= 1'b0;
        rx_end[port].valid  <= 1'b0;
        rx_end[port].length <= LEN_W'($urandom);
        void'(frame_q[port].pop_front());
      end
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  for (genvar port = 0; port < PORT_N; port++) begin : g_monitor
    expect_t  hdr_q    [$];
    expect_t  end_q    [$];
    hsr_hdr_t open_hdr;
    bit       open;
    longint   edge_n;

    always @(posedge clk) begin
      if (!rst_n) begin
        edge_n = 0;
        open   = 1'b0;
        hdr_q.delete();
        end_q.delete();
      end else begin
        edge_n++;

        // outputs of the records sampled one edge ago
        if (hdr[port].valid) begin
          check(hdr_q.size() != 0 && hdr_q[0].at == edge_n, $sformatf(
                "port %0d: header record not expected", port));
          if (hdr_q.size() != 0) begin
            check(hdr[port] == hdr_q[0].hdr, $sformatf(
                  "port %0d header %p expected %p", port, hdr[port], hdr_q[0].hdr));
            void'(hdr_q.pop_front());
          end
        end
        check(hdr_q.size() == 0 || hdr_q[0].at > edge_n, $sformatf(
              "port %0d: header record missing", port));
        if (frame_end[port].valid) begin
          check(end_q.size() != 0 && end_q[0].at == edge_n, $sformatf(
                "port %0d: end record not expected", port));
          if (end_q.size() != 0) begin
            check(frame_end[port] == end_q[0].rec, $sformatf(
                  "port %0d end %p expected %p", port, frame_end[port], end_q[0].rec));
            check(count[port] == end_q[0].count, $sformatf(
                  "port %0d count %b expected %b", port, count[port], end_q[0].count));
            void'(end_q.pop_front());
            frames_checked++;
          end
        end else begin
          check(count[port] == '0, "count pulse without an end record");
        end
        check(end_q.size() == 0 || end_q[0].at > edge_n, $sformatf(
              "port %0d: end record missing", port));

        // inputs of this edge
        if (rx_hdr[port].valid) begin
          expect_t e;
          e.at     = edge_n + 1;
          e.hdr    = expect_hdr(port, rx_hdr[port], cfg);
          open_hdr = e.hdr;
          open     = 1'b1;
          hdr_q.push_back(e);
        end
        if (rx_end[port].valid) begin
          expect_t e;
          check(open, "end record without a header");
          e    = expect_end(open_hdr, rx_end[port]);
          e.at = edge_n + 1;
          end_q.push_back(e);
          open = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Frame builders
  // ===========================================================================

  function automatic logic [47:0] random_unicast();
    logic [47:0] mac;
    mac     = {$urandom, 16'($urandom)};
    mac[40] = 1'b0;
    return mac;
  endfunction

  function automatic logic [47:0] random_group();
    logic [47:0] mac;
    mac     = {$urandom, 16'($urandom)};
    mac[40] = 1'b1;
    if (mac == '1) mac[0] = 1'b0;
    return mac;
  endfunction

  function automatic frame_t make_frame(logic [47:0] dst, logic [47:0] src, bit with_tag, bit vlan,
                                        int length, string label);
    frame_t f;
    f.dst       = dst;
    f.src       = src;
    f.vlan      = vlan;
    f.tci       = 16'($urandom);
    f.ethertype = with_tag ? 16'h892F : ($urandom % 2 ? 16'h0800 : 16'h88B8);
    f.length    = length;
    f.path_lsdu = {4'($urandom), 12'(length - 18 - (vlan ? 4 : 0))};
    f.seq       = 16'($urandom);
    f.status    = '0;
    f.end_delay = rand_range(1, 40);
    f.gap       = rand_range(0, 3);
    f.label     = label;
    return f;
  endfunction

  task automatic send(int port, frame_t f);
    frame_q[port].push_back(f);
  endtask

  task automatic wait_done();
    int guard;
    guard = 0;
    while ((frame_q[0].size() != 0) || (frame_q[1].size() != 0)) begin
      @(posedge clk);
      guard++;
      if (guard > 1_000_000) begin
        fail("frames not done");
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  `include "tb_hsr_parse_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    cycle          = 0;
    checks         = 0;
    frames_checked = 0;
    errors         = 0;
    cfg_churn      = 1'b0;
    cfg            = '0;
    cfg_next       = '0;
    rst_n          = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "classes";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (test_name)
      "classes": test_classes();
      "random":  test_random();
      default:   fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%0d classes seen", seen_class.size());
    foreach (seen_class[name]) $display("class %s: %0d", name, seen_class[name]);
    repeat (10) @(posedge clk);
    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $display("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
