// =============================================================================
// tbr_pkg.sv : shared types, sizes and constants
// =============================================================================

package tbr_pkg;

  // ===========================================================================
  // Block sizes
  // ===========================================================================

  localparam int unsigned PORT_N     = 2;
  localparam int unsigned CLASS_N    = 64;
  localparam int unsigned SUB_N      = 128;
  localparam int unsigned PUB_N      = 64;
  localparam int unsigned NODE_N     = 1024;
  localparam int unsigned TRIP_N     = 8;
  localparam int unsigned WINDOW_N   = 64;
  localparam int unsigned MEMBER_N   = 32;

  localparam int unsigned PORT_A     = 0;
  localparam int unsigned PORT_B     = 1;
  localparam logic [3:0]  LAN_ID_A   = 4'hA;
  localparam logic [3:0]  LAN_ID_B   = 4'hB;

  localparam int unsigned CLASS_W    = $clog2(CLASS_N);
  localparam int unsigned SUB_W      = $clog2(SUB_N);
  localparam int unsigned PUB_W      = $clog2(PUB_N);
  localparam int unsigned TCLASS_W   = 3;
  localparam int unsigned QUALITY_W  = 3;

  // ===========================================================================
  // Frame limits (bytes, FCS included unless noted)
  // ===========================================================================

  localparam int unsigned FRAME_MIN       = 64;
  localparam int unsigned FRAME_MAX       = 1536;
  localparam int unsigned LEN_W           = 11;
  localparam int unsigned HOST_TX_MIN     = 14;    // without FCS
  localparam int unsigned HOST_TX_MAX     = 1518;  // without FCS
  localparam int unsigned TEMPLATE_MAX    = 512;
  localparam int unsigned TEMPLATE_LEN_W  = 10;
  localparam int unsigned FIELD_OFF_W     = 9;
  localparam logic [15:0] PRP_SUFFIX      = 16'h88FB;
  localparam int unsigned RCT_BYTES       = 6;

  // ===========================================================================
  // Host interfaces
  // ===========================================================================

  localparam int unsigned AXIL_ADDR_W  = 20;
  localparam int unsigned AXIL_DATA_W  = 32;
  localparam int unsigned AXIS_DATA_W  = 32;
  localparam int unsigned AXIS_KEEP_W  = AXIS_DATA_W / 8;
  localparam int unsigned AXIS_USER_W  = 12;
  localparam int unsigned TS_TAG_W     = 8;

  localparam logic [1:0]  AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0]  AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0]  AXI_RESP_DECERR = 2'b11;

  // AXI4-Stream TX user bits, sampled on the first beat
  typedef struct packed {
    logic [TS_TAG_W-1:0] ts_tag;
    logic                ts_req;
    logic                no_rct;
    logic [1:0]          lans;     // bit 0 LAN A, bit 1 LAN B
  } host_tx_user_t;

  // ===========================================================================
  // Register windows and cfg bus
  // ===========================================================================

  // AXI address bits [19:16] select a unit window of 64 KiB
  localparam int unsigned CFG_ADDR_W   = 16;
  localparam int unsigned UNIT_N       = 7;

  typedef enum logic [3:0] {
    UNIT_REGS     = 4'd0,
    UNIT_CLK      = 4'd1,
    UNIT_CLASSIFY = 4'd2,
    UNIT_DD       = 4'd3,
    UNIT_GSUB     = 4'd4,
    UNIT_GPUB     = 4'd5,
    UNIT_TX       = 4'd6
  } unit_e;

  // valid is held with every field stable until the cycle after ack
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [CFG_ADDR_W-1:0] addr;   // byte address inside the window, word aligned
    logic [31:0]           wdata;
  } cfg_req_t;

  // ack is a one-cycle pulse that completes the request
  typedef struct packed {
    logic        ack;
    logic        err;
    logic [31:0] rdata;
  } cfg_rsp_t;

  // ===========================================================================
  // Time
  // ===========================================================================

  localparam int unsigned SEC_W      = 48;
  localparam int unsigned NS_W       = 30;
  localparam int unsigned FRAC_W     = 32;
  localparam int unsigned MONO_NS_W  = 48;
  localparam logic [NS_W-1:0] NS_PER_SEC = 30'd1_000_000_000;

  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } ptp_time_t;

  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } tstamp_t;

  typedef struct packed {
    logic [MONO_NS_W-1:0] ns;
    logic [FRAC_W-1:0]    frac;
  } mono_time_t;

  // increment per core cycle
  typedef struct packed {
    logic [7:0]        ns;
    logic [FRAC_W-1:0] frac;
  } rate_t;

  // 575 MHz: 1.739130435 ns per cycle
  localparam rate_t RATE_NOMINAL = '{ns: 8'd1, frac: 32'hBD37_A6F5};

  // ===========================================================================
  // Receive path
  // ===========================================================================

  // one word of the per-port receive stream, no backpressure
  typedef struct packed {
    logic        valid;
    logic        sof;
    logic        eof;
    logic [2:0]  nbytes;   // bytes in this word, 4 except on eof (0 only on an abort end)
    logic [31:0] data;     // first byte received in [7:0]
  } rx_word_t;

  typedef struct packed {
    logic abort;
    logic overflow;
    logic oversize;
    logic runt;
    logic rx_er;
    logic crc_err;
  } rx_status_t;

  localparam int unsigned CLS_KEY_W = 112;

  typedef struct packed {
    logic [47:0] dst;
    logic        vlan;
    logic [11:0] vid;
    logic [2:0]  pcp;
    logic [15:0] ethertype;
    logic [31:0] payload;   // first four bytes after the Ethertype, first byte in [31:24]
  } cls_key_t;

  // header extract, valid for one cycle per frame
  typedef struct packed {
    logic        valid;
    logic [47:0] src;
    cls_key_t    key;
  } rx_hdr_t;

  // frame-end record, valid in the cycle of the eof word
  typedef struct packed {
    logic             valid;
    logic [LEN_W-1:0] length;    // bytes from DA through FCS, saturating
    rx_status_t       status;
    logic [47:0]      trailer;   // last six bytes before the FCS, first byte in [47:40]
    logic [47:0]      src;
    tstamp_t          ts;        // SFD time, latency and PHY delay removed
  } rx_end_t;

  localparam int unsigned CLS_LAT_MAX = 8;
  localparam int unsigned DD_LAT_MAX  = 24;

  // classification result, one per header
  typedef struct packed {
    logic                valid;
    logic                hit;
    logic [CLASS_W-1:0]  entry;
    logic                to_host;
    logic                express;
    logic [TCLASS_W-1:0] tclass;
    logic                sub_valid;
    logic [SUB_W-1:0]    sub;
  } cls_result_t;

  // duplicate discard request, one per frame end
  typedef struct packed {
    logic             valid;
    logic [47:0]      src;
    logic [LEN_W-1:0] length;
    logic             vlan;      // frame carries a VLAN tag
    logic             good;      // status clean
    logic [47:0]      trailer;
    logic             stored;    // host ring kept the frame, or it was not for the host
  } dd_req_t;

  typedef struct packed {
    logic        valid;
    logic        host_accept;   // deliver to the host ring
    logic        sub_accept;    // first copy seen, deliver to supervision
    logic        prp;
    logic        wrong_lan;
    logic [3:0]  lan_id;
    logic [15:0] seq;
  } dd_verdict_t;

  // ===========================================================================
  // Transmit path
  // ===========================================================================

  typedef struct packed {
    logic [PUB_W-1:0]          pub;
    logic [1:0]                lans;
    logic [31:0]               stnum;
    logic [31:0]               sqnum;
    logic [31:0]               tal;       // milliseconds
    logic [63:0]               t_field;   // UTC seconds, 24-bit fraction, quality
    logic [FIELD_OFF_W-1:0]    off_stnum; // offset of the first value byte
    logic [FIELD_OFF_W-1:0]    off_sqnum;
    logic [FIELD_OFF_W-1:0]    off_tal;
    logic [FIELD_OFF_W-1:0]    off_t;
    logic [TEMPLATE_LEN_W-1:0] length;    // template bytes, DA through end of PDU
  } dispatch_t;

  typedef struct packed {
    logic             valid;
    logic [PUB_W-1:0] pub;
  } cancel_t;

  // ===========================================================================
  // Interrupt sources
  // ===========================================================================

  // unit interrupt lines into tbr_regs; the receive path's own sources sit there
  localparam int unsigned IRQ_N        = 2;
  localparam int unsigned IRQ_SUB      = 0;
  localparam int unsigned IRQ_TX       = 1;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [31:0] crc32_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] c;
    c = crc;
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
      if (c[0] ^ data[bit_idx]) c = (c >> 1) ^ 32'hEDB8_8320;
      else                      c = c >> 1;
    end
    return c;
  endfunction

endpackage
