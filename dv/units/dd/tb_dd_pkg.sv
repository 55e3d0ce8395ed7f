// =============================================================================
// tb_dd_pkg.sv : reference model of duplicate discard
// =============================================================================

package tb_dd_pkg;

  import tbr_pkg::*;

  // ===========================================================================
  // Constants of the specification
  // ===========================================================================

  localparam int M_SETS = 256;
  localparam int M_WAYS = 4;
  localparam int M_STASH = 16;
  localparam int M_LATENCY = 9;
  localparam int M_CLEAR = 256;
  localparam int M_SPACING = DD_LAT_MAX + 8;
  localparam int M_QUIET = 100;
  localparam int M_TRIAL_LIFE = 20;

  localparam logic [15:0] ADDR_CTRL = 16'h0000;
  localparam logic [15:0] ADDR_FORGET = 16'h0004;
  localparam logic [15:0] ADDR_STASH_USED = 16'h0008;
  localparam logic [15:0] ADDR_DUPLICATE = 16'h0010;
  localparam logic [15:0] ADDR_OUT_OF_WINDOW = 16'h0014;
  localparam logic [15:0] ADDR_WRONG_LAN = 16'h0018;
  localparam logic [15:0] ADDR_TABLE_FULL = 16'h001C;
  localparam logic [15:0] ADDR_NODE_NEW = 16'h0020;
  localparam logic [15:0] ADDR_AGED_OUT = 16'h0024;

  typedef enum int {
    C_DUP   = 0,
    C_OOW   = 1,
    C_WRONG = 2,
    C_FULL  = 3,
    C_NEW   = 4,
    C_AGED  = 5
  } counter_e;

  typedef enum int {
    ROW_NONE,
    ROW_N1,
    ROW_N2,
    ROW_C1,
    ROW_C2,
    ROW_C3,
    ROW_C4,
    ROW_C5
  } row_e;

  // ===========================================================================
  // Hashes
  // ===========================================================================

  function automatic logic [7:0] crc8(logic [47:0] mac, logic [7:0] poly);
    logic [7:0] c;
    c = 0;
    for (int b = 5; b >= 0; b--) begin
      c ^= mac[8*b+:8];
      for (int i = 0; i < 8; i++) c = c[7] ? ((c << 1) ^ poly) : (c << 1);
    end
    return c;
  endfunction

  // byte tables of both polynomials, built from crc8 on first use
  logic [7:0] crc_table[2][256];
  bit crc_table_ready = 0;

  function automatic logic [7:0] crc8_fast(logic [47:0] mac, int which);
    logic [7:0] c;
    if (!crc_table_ready) begin
      for (int v = 0; v < 256; v++) begin
        crc_table[0][v] = crc8(48'(v), 8'h07);
        crc_table[1][v] = crc8(48'(v), 8'h1D);
      end
      crc_table_ready = 1;
    end
    c = 0;
    for (int b = 5; b >= 0; b--) c = crc_table[which][c^mac[8*b+:8]];
    return c;
  endfunction

  function automatic logic [7:0] hash0(logic [47:0] mac);
    return crc8_fast(mac, 0);
  endfunction

  function automatic logic [7:0] hash1(logic [47:0] mac);
    return crc8_fast(mac, 1);
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================

  function automatic dd_req_t make_req(logic [47:0] mac, logic [15:0] seq, logic [3:0] lan_id,
                                       bit good, bit stored, int length = 64, bit with_tag = 0,
                                       bit prp = 1);
    dd_req_t        req;
    logic    [11:0] lsdu;
    req         = '0;
    req.valid   = 1'b1;
    req.src     = mac;
    req.length  = LEN_W'(length);
    req.vlan    = with_tag;
    req.good    = good;
    req.stored  = stored;
    lsdu        = 12'(length - (with_tag ? 22 : 18));
    req.trailer = {seq, lan_id, lsdu, prp ? 16'h88FB : 16'h88FA};
    return req;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  // windows are kept as shift registers: bit i is the number base - i
  typedef struct {
    bit          valid;
    logic [47:0] mac;
    longint      last;
    logic [15:0] base;
    bit [63:0]   seen;
    bit [63:0]   stored;
    bit          trial;
    logic [15:0] tbase;
    bit [63:0]   tseen[2];
    bit [63:0]   tstored;
    longint      tlast;
  } node_t;

  typedef struct {
    bit          valid;
    bit          host;
    bit          sub;
    bit          prp;
    bit          wrong;
    logic [3:0]  lan_id;
    logic [15:0] seq;
  } verdict_m_t;

  class dd_model;
    node_t  bank     [      2] [M_SETS][M_WAYS];
    node_t  stash    [M_STASH];
    longint count    [      6];
    int     forget;
    bit     enable;
    row_e   last_row;
    int     row_hits [  row_e];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (bank[b, s, w]) bank[b][s][w].valid = 0;
      foreach (stash[i]) stash[i].valid = 0;
      foreach (count[i]) count[i] = 0;
      forget   = 400;
      enable   = 1;
      last_row = ROW_NONE;
    endfunction

    function bit live(node_t n, longint now);
      return n.valid && (now - n.last <= forget);
    endfunction

    function int stash_used();
      int n;
      n = 0;
      foreach (stash[i]) if (stash[i].valid) n++;
      return n;
    endfunction

    function int valid_entries();
      int n;
      n = stash_used();
      foreach (bank[b, s, w]) if (bank[b][s][w].valid) n++;
      return n;
    endfunction

    function int expired_entries(longint now);
      int n;
      n = 0;
      foreach (stash[i]) if (stash[i].valid && !live(stash[i], now)) n++;
      foreach (bank[b, s, w]) if (bank[b][s][w].valid && !live(bank[b][s][w], now)) n++;
      return n;
    endfunction

    static function bit is_prp(dd_req_t req);
      int lsdu;
      int length;
      lsdu   = req.trailer[27:16];
      length = req.length;
      return (req.trailer[15:0] == 16'h88FB) && (lsdu == length - (req.vlan ? 22 : 18));
    endfunction

    // one request in arbitration order; now is its table time in ticks
    function verdict_m_t decide(int port, dd_req_t req, longint now, bit clearing);
      verdict_m_t v;
      v.valid  = 1;
      v.prp    = is_prp(req);
      v.lan_id = v.prp ? req.trailer[31:28] : 4'h0;
      v.seq    = v.prp ? req.trailer[47:32] : 16'h0;
      v.wrong  = v.prp && (v.lan_id != ((port == 0) ? 4'hA : 4'hB));
      last_row = ROW_NONE;
      if (!req.good) begin
        v.host = 0;
        v.sub  = 0;
        return v;
      end
      if (v.wrong) count[C_WRONG]++;
      if (!enable || clearing || !v.prp) begin
        v.host = 1;
        v.sub  = 1;
        return v;
      end
      table_decide(port, req.src, v.seq, req.stored, now, v.sub, v.host);
      if (row_hits.exists(last_row)) row_hits[last_row]++;
      else row_hits[last_row] = 1;
      return v;
    endfunction

    function void table_decide(int port, logic [47:0] mac, logic [15:0] s, bit st, longint now,
                               output bit sub, output bit host);
      int own_kind;  // 0 none, 1 bank, 2 stash
      int own_b, own_w, own_i;
      int h[2];
      h[0]     = hash0(mac);
      h[1]     = hash1(mac);
      own_kind = 0;
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < M_WAYS; w++) begin
          if (bank[b][h[b]][w].valid && bank[b][h[b]][w].mac == mac) begin
            own_kind = 1;
            own_b    = b;
            own_w    = w;
          end
        end
      end
      for (int i = 0; i < M_STASH; i++) begin
        if (stash[i].valid && stash[i].mac == mac) begin
          own_kind = 2;
          own_i    = i;
        end
      end

      if (own_kind == 1 && live(bank[own_b][h[own_b]][own_w], now)) begin
        window(bank[own_b][h[own_b]][own_w], port, s, st, now, sub, host);
        return;
      end
      if (own_kind == 2 && live(stash[own_i], now)) begin
        window(stash[own_i], port, s, st, now, sub, host);
        return;
      end

      // new node
      begin
        int    free_n [2];
        int    pick_b;
        int    pick_w;
        int    pick_i;
        node_t n;
        sub  = 1;
        host = 1;
        for (int b = 0; b < 2; b++) begin
          free_n[b] = 0;
          for (int w = 0; w < M_WAYS; w++) if (!live(bank[b][h[b]][w], now)) free_n[b]++;
        end
        pick_b = -1;
        pick_i = -1;
        if (free_n[0] + free_n[1] > 0) begin
          pick_b = (free_n[0] >= free_n[1]) ? 0 : 1;
          pick_w = -1;
          for (int w = M_WAYS - 1; w >= 0; w--)
          if (!live(bank[pick_b][h[pick_b]][w], now)) pick_w = w;
        end else begin
          for (int i = M_STASH - 1; i >= 0; i--) if (!live(stash[i], now)) pick_i = i;
        end
        if (pick_b < 0 && pick_i < 0) begin
          last_row = ROW_N2;
          count[C_FULL]++;
          return;
        end
        last_row = ROW_N1;
        count[C_NEW]++;
        if (own_kind == 1) bank[own_b][h[own_b]][own_w].valid = 0;
        if (own_kind == 2) stash[own_i].valid = 0;
        n.valid    = 1;
        n.mac      = mac;
        n.last     = now;
        n.base     = s;
        n.seen     = 64'h1;
        n.stored   = st ? 64'h1 : 64'h0;
        n.trial    = 0;
        n.tbase    = 0;
        n.tseen[0] = 0;
        n.tseen[1] = 0;
        n.tstored  = 0;
        n.tlast    = 0;
        if (pick_b >= 0) bank[pick_b][h[pick_b]][pick_w] = n;
        else stash[pick_i] = n;
      end
    endfunction

    // rows C1 to C5 of the case table
    function void window(ref node_t n, input int port, input logic [15:0] s, input bit st,
                         input longint now, output bit sub, output bit host);
      logic [15:0] a;
      logic [15:0] d;
      logic [15:0] ta;
      logic [15:0] td;
      bit          open;
      bit          quiet;
      a     = s - n.base;
      d     = n.base - s;
      ta    = s - n.tbase;
      td    = n.tbase - s;
      open  = n.trial && (now - n.tlast <= M_TRIAL_LIFE);
      quiet = (now - n.last >= M_QUIET);
      if (d <= 63) begin
        last_row  = ROW_C1;
        sub       = !n.seen[d];
        host      = !n.stored[d];
        n.seen[d] = 1;
        if (st) n.stored[d] = 1;
        n.trial = 0;
        n.last  = now;
      end else if (open && td <= 63 && n.tseen[1-port][td] && quiet) begin
        last_row   = ROW_C2;
        n.base     = n.tbase;
        n.seen     = n.tseen[0] | n.tseen[1];
        n.stored   = n.tstored;
        sub        = !n.seen[td];
        host       = !n.stored[td];
        n.seen[td] = 1;
        if (st) n.stored[td] = 1;
        n.trial = 0;
        n.last  = now;
      end else if (open && td <= 63) begin
        last_row          = ROW_C3;
        sub               = !(n.tseen[0][td] || n.tseen[1][td]);
        host              = !n.tstored[td];
        n.tseen[port][td] = 1;
        if (st) n.tstored[td] = 1;
        n.tlast = now;
      end else if (a >= 1 && a <= 32767) begin
        last_row    = ROW_C4;
        sub         = 1;
        host        = 1;
        n.seen      = (a >= 64) ? 64'h0 : (n.seen << a);
        n.stored    = (a >= 64) ? 64'h0 : (n.stored << a);
        n.seen[0]   = 1;
        n.stored[0] = st;
        n.base      = s;
        n.trial     = 0;
        n.last      = now;
      end else begin
        last_row = ROW_C5;
        sub      = 1;
        host     = 1;
        if (open && ta >= 1 && ta <= 32767) begin
          for (int k = 0; k < 2; k++) n.tseen[k] = (ta >= 64) ? 64'h0 : (n.tseen[k] << ta);
          n.tstored = (ta >= 64) ? 64'h0 : (n.tstored << ta);
        end else begin
          n.tseen[0] = 0;
          n.tseen[1] = 0;
          n.tstored  = 0;
        end
        n.trial          = 1;
        n.tbase          = s;
        n.tseen[port][0] = 1;
        n.tstored[0]     = st;
        n.tlast          = now;
      end
      if (!sub) count[C_DUP]++;
      if (last_row == ROW_C3 || last_row == ROW_C5) count[C_OOW]++;
    endfunction
  endclass

  // ===========================================================================
  // MACs with chosen hashes
  // ===========================================================================

  // The low 16 bits of a MAC map one to one onto the pair of hashes, so any
  // upper 32 bits can be completed to hit a chosen set in each bank.
  class mac_maker;
    logic [15:0] low_of[int];

    function new();
      for (int low = 0; low < 65536; low++) begin
        logic [47:0] m;
        m                            = 48'(low);
        low_of[{hash1(m), hash0(m)}] = 16'(low);
      end
    endfunction

    function logic [47:0] make(logic [31:0] high, logic [7:0] h0, logic [7:0] h1);
      logic [47:0] m;
      logic [ 7:0] g0;
      logic [ 7:0] g1;
      m  = {high, 16'h0};
      g0 = hash0(m) ^ h0;
      g1 = hash1(m) ^ h1;
      return {high, low_of[{g1, g0}]};
    endfunction
  endclass

endpackage
