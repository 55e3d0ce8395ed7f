// =============================================================================
// tb_hsr_dd_pkg.sv : reference model of HSR duplicate discard
// =============================================================================

package tb_hsr_dd_pkg;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;

  // ===========================================================================
  // Constants of the specification
  // ===========================================================================

  localparam int M_SETS = 256;
  localparam int M_WAYS = 4;
  localparam int M_STASH = 16;
  localparam int M_LATENCY = 20;
  localparam int M_SPACING = 20;
  localparam int M_CLEAR = 256;
  localparam int M_PERIOD = 10;
  localparam int M_SWEEP_EVERY = 2048;
  localparam int M_QUIET = 100;
  localparam int M_TRIAL_LIFE = 20;
  localparam int M_FORGET_MAX = 60000;

  // source index: read slot of each source is twice its index
  localparam int SRC_HDR_A = 0;
  localparam int SRC_HDR_B = 1;
  localparam int SRC_END_A = 2;
  localparam int SRC_END_B = 3;
  localparam int SRC_SWEEP = 4;
  localparam int SRC_N = 4;

  localparam logic [15:0] ADDR_FORGET = 16'h0004;
  localparam logic [15:0] ADDR_STASH_USED = 16'h0008;
  localparam logic [15:0] ADDR_OUT_OF_WINDOW = 16'h0014;
  localparam logic [15:0] ADDR_TABLE_FULL = 16'h001C;
  localparam logic [15:0] ADDR_NODE_NEW = 16'h0020;
  localparam logic [15:0] ADDR_AGED_OUT = 16'h0024;

  typedef enum int {
    C_OOW  = 0,
    C_FULL = 1,
    C_NEW  = 2,
    C_AGED = 3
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
  // Frames
  // ===========================================================================

  // One frame on one port: its header record and its frame-end request, with
  // the verdicts that the model gives them.
  class frame_c;
    int          port;
    logic [47:0] src;
    logic [15:0] seq;
    logic [15:0] hdr_seq;  // sequence the header record carries
    bit          accept;
    bit          has_tag;
    bit          own_src;
    bit          own_dst;
    bit          to_host;
    bit          admitted;
    bit          good;
    bit          stored;
    bit          stomped;
    longint      hdr_cycle;
    longint      end_cycle;

    // model verdicts
    bit          hdr_done;
    bit          forward;
    bit          refused;
    bit          fwd_dup;
    bit          end_done;
    bit          deliver;
    bit          host_dup;
    bit          forwarded;  // the flag its frame-end request carried
    row_e        row;

    function new(int port, logic [47:0] src, logic [15:0] seq);
      this.port     = port;
      this.src      = src;
      this.seq      = seq;
      this.hdr_seq  = seq;
      this.accept   = 1;
      this.has_tag   = 1;
      this.own_src  = 0;
      this.own_dst  = 0;
      this.to_host  = 1;
      this.admitted = 1;
      this.good     = 1;
      this.stored   = 1;
      this.stomped  = 0;
      this.hdr_done = 0;
      this.end_done = 0;
      this.row      = ROW_NONE;
    endfunction

    function bit candidate();
      return accept && has_tag && !own_src && !own_dst;
    endfunction

    function bit access();
      return accept && has_tag && !own_src;
    endfunction

    function hsr_hdr_t hdr();
      hsr_hdr_t h;
      h         = '0;
      h.valid   = 1'b1;
      h.accept  = accept;
      h.has_tag  = has_tag;
      h.own_src = own_src;
      h.own_dst = own_dst;
      h.group   = !own_dst;
      h.to_host = to_host;
      h.dst     = own_dst ? 48'h0200_0000_00AA : 48'hFFFF_FFFF_FFFF;
      h.src     = src;
      h.seq     = hdr_seq;
      return h;
    endfunction

    function hsr_end_req_t end_req();
      hsr_end_req_t r;
      r           = '0;
      r.valid     = 1'b1;
      r.access    = access();
      r.good      = good;
      r.forwarded = forwarded;
      r.to_host   = to_host;
      r.stored    = stored;
      r.src       = src;
      r.seq       = seq;
      return r;
    endfunction
  endclass

  // ===========================================================================
  // Model
  // ===========================================================================

  // Windows are shift registers: bit i stands for the number base - i.
  typedef struct {
    logic [47:0] mac;
    longint      last;
    logic [15:0] base;
    bit [63:0]   sent[2];
    bit [63:0]   host;
    bit          trial;
    logic [15:0] tbase;
    bit [63:0]   tseen[2];
    bit [63:0]   thost;
    longint      tlast;
    // where the entry sits: bank 0 or 1, or 2 for the stash
    int          bank;
    int          set;
    int          way;
  } node_t;

  class hsr_dd_model;
    // valid entries by MAC, and the MAC held by each table place
    node_t       nodes         [logic [47:0]];
    bit          bank_used     [2][M_SETS][M_WAYS];
    logic [47:0] bank_mac      [2][M_SETS][M_WAYS];
    bit          stash_used_v  [M_STASH];
    logic [47:0] stash_mac     [M_STASH];
    longint      count         [4];
    longint      fwd_dups      [2];
    longint      host_dups     [2];
    int          forget;
    int          sweeps;
    row_e        last_row;
    int          row_hits      [row_e];

    function new();
      reset();
    endfunction

    function void reset();
      nodes.delete();
      foreach (bank_used[b, s, w]) bank_used[b][s][w] = 0;
      foreach (stash_used_v[i]) stash_used_v[i] = 0;
      foreach (count[i]) count[i] = 0;
      fwd_dups  = '{0, 0};
      host_dups = '{0, 0};
      forget    = 400;
      sweeps    = 0;
      last_row  = ROW_NONE;
    endfunction

    function bit live(logic [47:0] mac, longint now);
      return nodes.exists(mac) && (now - nodes[mac].last <= forget);
    endfunction

    function bit place_live(int bank, int set, int way, longint now);
      if (bank < 2) return bank_used[bank][set][way] && live(bank_mac[bank][set][way], now);
      return stash_used_v[way] && live(stash_mac[way], now);
    endfunction

    function int stash_used();
      int n;
      n = 0;
      foreach (stash_used_v[i]) if (stash_used_v[i]) n++;
      return n;
    endfunction

    function int live_nodes(longint now);
      int n;
      n = 0;
      foreach (nodes[m]) if (live(m, now)) n++;
      return n;
    endfunction

    function void drop(logic [47:0] mac);
      node_t n;
      n = nodes[mac];
      if (n.bank < 2) bank_used[n.bank][n.set][n.way] = 0;
      else stash_used_v[n.way] = 0;
      nodes.delete(mac);
    endfunction

    // -------------------------------------------------------------------------
    // Header access
    // -------------------------------------------------------------------------

    // Marked in the main window when sent on q, and behind it in an open
    // trial when a good copy already ended on this port.
    function void header(frame_c f, longint now, bit clearing);
      int          q;
      logic [15:0] d;
      logic [15:0] td;
      bit          open;
      bit          marked;
      q          = 1 - f.port;
      marked     = 0;
      f.hdr_done = 1;
      if (f.candidate() && !clearing && live(f.src, now)) begin
        d    = nodes[f.src].base - f.hdr_seq;
        td   = nodes[f.src].tbase - f.hdr_seq;
        open = nodes[f.src].trial && (now - nodes[f.src].tlast <= M_TRIAL_LIFE);
        if (d <= 63) marked = nodes[f.src].sent[q][d];
        else if (open && td <= 63) marked = nodes[f.src].tseen[f.port][td];
      end
      f.fwd_dup = f.candidate() && marked;
      f.forward = f.candidate() && !marked && f.admitted;
      f.refused = f.candidate() && !marked && !f.admitted;
      if (f.fwd_dup) fwd_dups[f.port]++;
    endfunction

    // -------------------------------------------------------------------------
    // Frame-end access
    // -------------------------------------------------------------------------

    function void frame_end(frame_c f, longint now, bit clearing);
      bit keep;
      keep       = f.to_host && f.stored;
      f.end_done = 1;
      f.row      = ROW_NONE;
      last_row   = ROW_NONE;
      if (!f.good) begin
        f.deliver = 0;
      end else if (!f.access() || clearing) begin
        f.deliver = keep;
      end else begin
        f.deliver = table_end(f.port, f.src, f.seq, f.forwarded, keep, now);
        f.row     = last_row;
        if (row_hits.exists(last_row)) row_hits[last_row]++;
        else row_hits[last_row] = 1;
      end
      f.host_dup = f.access() && f.good && keep && !f.deliver;
      if (f.host_dup) host_dups[f.port]++;
    endfunction

    function bit table_end(int port, logic [47:0] mac, logic [15:0] s, bit fwd, bit keep,
                           longint now);
      int h[2];
      h[0] = tb_dd_pkg::hash0(mac);
      h[1] = tb_dd_pkg::hash1(mac);
      if (live(mac, now)) begin
        node_t n;
        bit    deliver;
        n          = nodes[mac];
        deliver    = window(n, port, s, fwd, keep, now);
        nodes[mac] = n;
        return deliver;
      end

      // new node: the emptier set, bank 0 on a tie, lowest way; then the stash
      begin
        int    free_n[2];
        int    pick_bank;
        int    pick_way;
        node_t n;
        pick_bank = -1;
        pick_way  = -1;
        for (int b = 0; b < 2; b++) begin
          free_n[b] = 0;
          for (int w = 0; w < M_WAYS; w++) if (!place_live(b, h[b], w, now)) free_n[b]++;
        end
        if (free_n[0] + free_n[1] > 0) begin
          pick_bank = (free_n[0] >= free_n[1]) ? 0 : 1;
          for (int w = M_WAYS - 1; w >= 0; w--) if (!place_live(pick_bank, h[pick_bank], w, now)) pick_way = w;
        end else begin
          for (int i = M_STASH - 1; i >= 0; i--) if (!place_live(2, 0, i, now)) pick_way = i;
          if (pick_way >= 0) pick_bank = 2;
        end
        if (pick_bank < 0) begin
          last_row = ROW_N2;
          count[C_FULL]++;
          return keep;
        end
        last_row = ROW_N1;
        count[C_NEW]++;

        // the node's own expired entry goes, and so does an expired entry
        // of another node that the new one replaces
        if (nodes.exists(mac)) drop(mac);
        if (pick_bank < 2 && bank_used[pick_bank][h[pick_bank]][pick_way]) begin
          drop(bank_mac[pick_bank][h[pick_bank]][pick_way]);
        end
        if (pick_bank == 2 && stash_used_v[pick_way]) drop(stash_mac[pick_way]);

        n.mac      = mac;
        n.last     = now;
        n.base     = s;
        n.sent[0]  = 0;
        n.sent[1]  = 0;
        n.sent[1-port][0] = fwd;
        n.host     = keep ? 64'h1 : 64'h0;
        n.trial    = 0;
        n.tbase    = 0;
        n.tseen[0] = 0;
        n.tseen[1] = 0;
        n.thost    = 0;
        n.tlast    = 0;
        n.bank     = pick_bank;
        n.set      = (pick_bank < 2) ? h[pick_bank] : 0;
        n.way      = pick_way;
        nodes[mac] = n;
        if (pick_bank < 2) begin
          bank_used[pick_bank][h[pick_bank]][pick_way] = 1;
          bank_mac[pick_bank][h[pick_bank]][pick_way]  = mac;
        end else begin
          stash_used_v[pick_way] = 1;
          stash_mac[pick_way]    = mac;
        end
        return keep;
      end
    endfunction

    // rows C1 to C5
    function bit window(ref node_t n, input int port, input logic [15:0] s, input bit fwd,
                        input bit keep, input longint now);
      logic [15:0] a;
      logic [15:0] d;
      logic [15:0] ta;
      logic [15:0] td;
      bit          open;
      bit          quiet;
      bit          deliver;
      int          q;
      q     = 1 - port;
      a     = s - n.base;
      d     = n.base - s;
      ta    = s - n.tbase;
      td    = n.tbase - s;
      open  = n.trial && (now - n.tlast <= M_TRIAL_LIFE);
      quiet = (now - n.last >= M_QUIET);
      if (d <= 63) begin
        last_row = ROW_C1;
        deliver  = keep && !n.host[d];
        if (fwd) n.sent[q][d] = 1;
        if (deliver) n.host[d] = 1;
        n.trial = 0;
        n.last  = now;
      end else if (open && td <= 63 && n.tseen[q][td] && quiet) begin
        last_row  = ROW_C2;
        n.base    = n.tbase;
        n.host    = n.thost;
        n.sent[0] = n.tseen[1];
        n.sent[1] = n.tseen[0];
        deliver   = keep && !n.host[td];
        if (fwd) n.sent[q][td] = 1;
        if (deliver) n.host[td] = 1;
        n.trial = 0;
        n.last  = now;
      end else if (open && td <= 63) begin
        last_row          = ROW_C3;
        deliver           = keep && !n.thost[td];
        n.tseen[port][td] = 1;
        if (deliver) n.thost[td] = 1;
        n.tlast = now;
      end else if (a >= 1 && a <= 32767) begin
        last_row = ROW_C4;
        deliver  = keep;
        for (int k = 0; k < 2; k++) n.sent[k] = (a >= 64) ? 64'h0 : (n.sent[k] << a);
        n.host       = (a >= 64) ? 64'h0 : (n.host << a);
        n.sent[q][0] = fwd;
        n.host[0]    = deliver;
        n.base       = s;
        n.trial      = 0;
        n.last       = now;
      end else begin
        last_row = ROW_C5;
        deliver  = keep;
        if (open && ta >= 1 && ta <= 32767) begin
          for (int k = 0; k < 2; k++) n.tseen[k] = (ta >= 64) ? 64'h0 : (n.tseen[k] << ta);
          n.thost = (ta >= 64) ? 64'h0 : (n.thost << ta);
        end else begin
          n.tseen[0] = 0;
          n.tseen[1] = 0;
          n.thost    = 0;
        end
        n.trial          = 1;
        n.tbase          = s;
        n.tseen[port][0] = 1;
        n.thost[0]       = deliver;
        n.tlast          = now;
      end
      if (last_row == ROW_C3 || last_row == ROW_C5) count[C_OOW]++;
      return deliver;
    endfunction

    // -------------------------------------------------------------------------
    // Sweep
    // -------------------------------------------------------------------------

    function void sweep(longint now);
      int set;
      int slot;
      set  = sweeps % M_SETS;
      slot = sweeps % M_STASH;
      sweeps++;
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < M_WAYS; w++) begin
          if (bank_used[b][set][w] && !live(bank_mac[b][set][w], now)) begin
            drop(bank_mac[b][set][w]);
            count[C_AGED]++;
          end
        end
      end
      if (stash_used_v[slot] && !live(stash_mac[slot], now)) begin
        drop(stash_mac[slot]);
        count[C_AGED]++;
      end
    endfunction
  endclass

endpackage
