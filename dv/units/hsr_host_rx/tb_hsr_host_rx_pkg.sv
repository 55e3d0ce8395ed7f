// =============================================================================
// tb_hsr_host_rx_pkg.sv : frames and expected packets of the host rings
// =============================================================================

package tb_hsr_host_rx_pkg;

  import tbr_pkg::*;
  import tbr_hsr_pkg::*;

  localparam int unsigned HEADER_BEATS = 4;

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  typedef enum int {
    KIND_GOOD,
    KIND_RUNT,
    KIND_CRC,
    KIND_RX_ER,
    KIND_OVERSIZE,
    KIND_ABORT
  } kind_e;

  // ===========================================================================
  // One received frame, as the stream and the parser present it
  // ===========================================================================

  class tb_frame;
    int                  port;
    int                  serial;
    kind_e               kind;
    byte unsigned        bytes     [$];
    bit                  is_tagged;
    bit                  vlan;
    bit                  decoy;
    bit                  accept;
    bit                  own_src;
    bit                  to_host;
    bit                  forwarded;
    bit                  lsdu_err;
    logic         [ 3:0] path;
    logic         [11:0] lsdu;
    logic         [15:0] seq;
    logic         [47:0] dst;
    logic         [47:0] src;
    tstamp_t             ts;
    rx_status_t          status;
    longint              word_cyc  [$];

    // bytes DA through FCS that the stream carries
    function int length();
      return bytes.size();
    endfunction

    function bit good();
      return status == '0;
    endfunction

    function bit for_host();
      return to_host && accept && !(is_tagged && own_src);
    endfunction

    function bit access ();
      return accept && is_tagged && !own_src;
    endfunction

    // an abort end word carries no byte and follows the last full word
    function int words();
      if (kind == KIND_ABORT) return bytes.size() / 4 + 1;
      return (bytes.size() + 3) / 4;
    endfunction

    function rx_word_t word(int idx);
      rx_word_t w;
      int       nbytes;
      w       = '0;
      w.valid = 1'b1;
      w.sof   = idx == 0;
      w.eof   = idx == words() - 1;
      nbytes  = bytes.size() - 4 * idx;
      if (nbytes > 4) nbytes = 4;
      if (nbytes < 0) nbytes = 0;
      w.nbytes = 3'(nbytes);
      for (int b = 0; b < nbytes; b++) w.data[8*b+:8] = bytes[4*idx+b];
      return w;
    endfunction

    // the word that completes the gmii_rx header record
    function int header_word();
      int idx;
      idx = (bytes.size() > 13 && bytes[12] == 8'h81 && bytes[13] == 8'h00) ? 5 : 4;
      if (idx > words() - 1) idx = words() - 1;
      return idx;
    endfunction

    // first word of the tag, when tagged
    function int tag_word();
      return vlan ? 4 : 3;
    endfunction

    // the ring writes one word for this input word
    function bit ring_word(int idx);
      rx_word_t w;
      w = word(idx);
      if (!is_tagged || idx < tag_word()) return w.nbytes != 0;
      if (idx == tag_word()) return 1'b0;
      if (idx == tag_word() + 1) return w.eof && (w.nbytes > 2);
      return 1'b1;
    endfunction

    function int host_length();
      int len;
      len = bytes.size() - 4 - (is_tagged ? HSR_TAG_BYTES : 0);
      return (len < 0) ? 0 : len;
    endfunction

    function hsr_hdr_t hdr_record();
      hsr_hdr_t h;
      h         = '0;
      h.valid   = 1'b1;
      h.accept  = accept;
      h.has_tag = is_tagged;
      h.vlan    = vlan;
      h.own_src = own_src;
      h.own_dst = 1'b0;
      h.group   = dst[40];
      h.to_host = to_host;
      h.dst     = dst;
      h.src     = src;
      h.path    = path;
      h.lsdu    = lsdu;
      h.seq     = seq;
      return h;
    endfunction

    function hsr_end_t end_record();
      hsr_end_t e;
      e           = '0;
      e.valid     = 1'b1;
      e.hdr       = hdr_record();
      e.hdr.valid = 1'b0;
      e.good      = good();
      e.status    = status;
      e.lsdu_err  = lsdu_err;
      e.length    = LEN_W'(bytes.size());
      e.ts        = ts;
      return e;
    endfunction
  endclass

  // ===========================================================================
  // Frame builder
  // ===========================================================================

  function automatic tb_frame make_frame(int port, int serial, kind_e kind, int len_min,
                                         int len_max);
    tb_frame        f;
    int             len;
    int             lsdu_ok;
    logic    [15:0] inner_type;
    f           = new();
    f.port      = port;
    f.serial    = serial;
    f.kind      = kind;
    f.is_tagged = chance(65);
    f.vlan      = chance(30);
    f.accept    = chance(93);
    f.own_src   = chance(5);
    f.to_host   = chance(80);
    f.forwarded = chance(50);
    f.path      = 4'($urandom);
    f.seq       = 16'($urandom);
    f.dst       = 48'({$urandom, $urandom});
    f.src       = 48'({$urandom, $urandom});
    f.ts.sec    = SEC_W'({$urandom, $urandom});
    f.ts.ns     = NS_W'($urandom % 1_000_000_000);
    f.status    = '0;

    case (rand_range(
        0, 9
    ))
      0, 1, 2, 3, 4, 5: len = rand_range(64, 128);
      6, 7, 8:          len = rand_range(129, 600);
      default:          len = rand_range(601, len_max);
    endcase
    if (len < len_min) len = len_min;
    if (len > len_max) len = len_max;
    if (kind == KIND_OVERSIZE) len = HSR_FRAME_MAX;

    // destination, source, VLAN tag, HSR tag, EtherType, payload, FCS
    for (int b = 5; b >= 0; b--) f.bytes.push_back(f.dst[8*b+:8]);
    for (int b = 5; b >= 0; b--) f.bytes.push_back(f.src[8*b+:8]);
    if (f.vlan) begin
      f.bytes.push_back(8'h81);
      f.bytes.push_back(8'h00);
      f.bytes.push_back(8'($urandom));
      f.bytes.push_back(8'($urandom));
    end
    lsdu_ok = len - 4 - 14 - (f.vlan ? 4 : 0);
    f.lsdu  = chance(85) ? 12'(lsdu_ok) : 12'($urandom);
    if (f.is_tagged) begin
      f.bytes.push_back(8'h89);
      f.bytes.push_back(8'h2F);
      f.bytes.push_back({f.path, f.lsdu[11:8]});
      f.bytes.push_back(f.lsdu[7:0]);
      f.bytes.push_back(f.seq[15:8]);
      f.bytes.push_back(f.seq[7:0]);
    end
    do
    inner_type = 16'($urandom);
    while (inner_type == HSR_ETHERTYPE || inner_type == HSR_VLAN_TPID);
    f.bytes.push_back(inner_type[15:8]);
    f.bytes.push_back(inner_type[7:0]);

    // an untagged frame may carry the HSR EtherType where a VLAN frame would
    f.decoy = !f.is_tagged && !f.vlan && chance(20);
    while (f.bytes.size() < len - 4) begin
      f.bytes.push_back(8'($urandom));
    end
    if (f.decoy) begin
      f.bytes[16] = 8'h89;
      f.bytes[17] = 8'h2F;
    end
    for (int b = 0; b < 4; b++) f.bytes.push_back(8'($urandom));
    f.lsdu_err = f.is_tagged && (f.lsdu != 12'(lsdu_ok));

    case (kind)
      KIND_RUNT: begin
        len = rand_range(1, 63);
        while (f.bytes.size() > len) void'(f.bytes.pop_back());
        f.status.runt    = 1'b1;
        f.status.crc_err = chance(50);
      end
      KIND_CRC:      f.status.crc_err = 1'b1;
      KIND_RX_ER:    f.status.rx_er = 1'b1;
      KIND_OVERSIZE: f.status.oversize = 1'b1;
      KIND_ABORT: begin
        len = 4 * rand_range(1, f.bytes.size() / 4);
        while (f.bytes.size() > len) void'(f.bytes.pop_back());
        f.status.abort = 1'b1;
      end
      default:       ;
    endcase
    return f;
  endfunction

  // ===========================================================================
  // Expected AXI4-Stream packet
  // ===========================================================================

  class host_pkt;
    int          port;
    int          serial;
    logic [31:0] beats     [$];
    logic [ 3:0] last_keep;
  endclass

  function automatic host_pkt make_pkt(tb_frame f);
    host_pkt             p;
    byte unsigned        host_bytes[$];
    int                  host_len;
    int                  tag_at;
    logic         [31:0] word;
    p        = new();
    p.port   = f.port;
    p.serial = f.serial;
    host_len = f.host_length();
    tag_at   = f.vlan ? 16 : 12;
    for (int b = 0; b < f.bytes.size(); b++) begin
      if (f.is_tagged && b >= tag_at && b < tag_at + HSR_TAG_BYTES) continue;
      host_bytes.push_back(f.bytes[b]);
    end
    p.beats.push_back({
                      8'b0,
                      f.is_tagged ? f.path : 4'h0,
                      f.lsdu_err,
                      f.vlan,
                      !f.is_tagged,
                      1'(f.port),
                      16'(host_len)
                      });
    p.beats.push_back({16'b0, f.is_tagged ? f.seq : 16'h0});
    p.beats.push_back({2'b0, f.ts.ns});
    p.beats.push_back(f.ts.sec[31:0]);
    for (int i = 0; i < host_len; i += 4) begin
      word = '0;
      for (int b = 0; b < 4; b++) if (i + b < host_len) word[8*b+:8] = host_bytes[i+b];
      p.beats.push_back(word);
    end
    case (host_len % 4)
      1:       p.last_keep = 4'h1;
      2:       p.last_keep = 4'h3;
      3:       p.last_keep = 4'h7;
      default: p.last_keep = 4'hF;
    endcase
    return p;
  endfunction

endpackage
