// =============================================================================
// tbr_hsr_pkg.sv : HSR node types, sizes and unit interfaces
// =============================================================================

package tbr_hsr_pkg;

  import tbr_pkg::*;

  // ===========================================================================
  // Frame format
  // ===========================================================================

  localparam logic [15:0] HSR_ETHERTYPE  = 16'h892F;
  localparam logic [15:0] HSR_VLAN_TPID  = 16'h8100;
  localparam int unsigned HSR_TAG_BYTES  = 6;
  localparam int unsigned HSR_SEQ_W      = 16;
  localparam int unsigned HSR_LSDU_W     = 12;
  localparam int unsigned HSR_PATH_W     = 4;
  localparam int unsigned NET_ID_W       = 3;
  localparam int unsigned MCAST_N        = 64;
  localparam int unsigned MCAST_W        = $clog2(MCAST_N);

  // bytes DA through FCS that the forward buffer takes of one frame
  localparam int unsigned HSR_FRAME_MAX  = 1536;
  localparam int unsigned HSR_FCS_BYTES  = 4;

  // host transmit frames, without FCS and without the HSR tag
  localparam int unsigned HSR_HOST_MIN   = 14;
  localparam int unsigned HSR_HOST_MAX   = 1518;

  // ===========================================================================
  // Memories
  // ===========================================================================

  localparam int unsigned FWD_WORDS        = 2048;  // 8 KiB per direction
  localparam int unsigned FWD_ADDR_W       = $clog2(FWD_WORDS);
  localparam int unsigned HOST_EXP_WORDS   = 1024;  // 4 KiB
  localparam int unsigned HOST_NRM_WORDS   = 3072;  // 12 KiB
  localparam int unsigned HOST_RING_WORDS  = 4096;  // 16 KiB per port
  localparam int unsigned HOST_UNSENT_MAX  = 32;

  // ===========================================================================
  // Fixed latencies (core cycles)
  // ===========================================================================

  // parse output after the gmii_rx header or end record
  localparam int unsigned HSR_PARSE_LAT = 1;

  // forwarding verdict after the parse header, host verdict after the
  // frame-end request
  localparam int unsigned HSR_HDR_LAT   = 20;
  localparam int unsigned HSR_END_LAT   = 20;

  // Duplicate discard takes a request of each source at most every
  // HSR_HDR_LAT cycles. A start word leaves a receive port more than
  // HSR_SOF_SPACING cycles after the previous header, so the header records
  // of a port keep that spacing while it empties a backlog of short frames.
  localparam int unsigned HSR_SOF_SPACING = HSR_HDR_LAT - 1;

  // ===========================================================================
  // Settings from the register unit
  // ===========================================================================

  typedef struct packed {
    logic [47:0]        own_mac;
    logic [NET_ID_W-1:0] net_id;
    logic [MCAST_N-1:0] mcast_filter;
    logic               fwd_enable;
    logic [PORT_N-1:0]  port_enable;
  } hsr_cfg_t;

  // AXI4-Stream TX user bits, sampled on the first beat
  typedef struct packed {
    logic [1:0]          reserved;
    logic                express;
    logic                ts_req;
    logic [TS_TAG_W-1:0] ts_tag;
  } hsr_tx_user_t;

  // ===========================================================================
  // Parse outputs
  // ===========================================================================

  // header record, one per frame, HSR_PARSE_LAT cycles after the gmii_rx header
  typedef struct packed {
    logic                  valid;
    logic                  accept;    // the port is enabled
    logic                  has_tag;   // EtherType 0x892F after SA or after one VLAN tag
    logic                  vlan;
    logic                  own_src;   // SA is the node's own MAC
    logic                  own_dst;   // DA is the node's own unicast MAC
    logic                  group;     // DA multicast or broadcast
    logic                  to_host;   // own unicast, broadcast, or multicast taken by the filter
    logic [47:0]           dst;
    logic [47:0]           src;
    logic [HSR_PATH_W-1:0] path;
    logic [HSR_LSDU_W-1:0] lsdu;
    logic [HSR_SEQ_W-1:0]  seq;
  } hsr_hdr_t;

  // end record, one per frame, HSR_PARSE_LAT cycles after the gmii_rx end record
  typedef struct packed {
    logic             valid;
    hsr_hdr_t         hdr;       // the frame's header record, valid bit cleared
    logic             good;      // status clean
    rx_status_t       status;
    logic             lsdu_err;  // tagged, and LSDU size differs from the length
    logic [LEN_W-1:0] length;    // bytes DA through FCS, saturating
    tstamp_t          ts;
  } hsr_end_t;

  // ===========================================================================
  // Duplicate discard
  // ===========================================================================

  // forwarding verdict, HSR_HDR_LAT cycles after every header record
  // A forward candidate is accepted, tagged, not the node's own source and
  // not addressed to the node's own unicast MAC.
  typedef struct packed {
    logic valid;
    logic forward;   // admitted candidate, not yet sent on the other port
    logic refused;   // candidate not yet sent on the other port, but not admitted
    logic dup;       // candidate already sent on the other port
  } hsr_fwd_verdict_t;

  // frame-end request, from the host receive side, one per end record
  typedef struct packed {
    logic                 valid;
    logic                 access;     // accepted, tagged and not the node's own
    logic                 good;
    logic                 forwarded;  // forwarded and not stomped
    logic                 to_host;
    logic                 stored;     // the host ring kept it
    logic [47:0]          src;
    logic [HSR_SEQ_W-1:0] seq;
  } hsr_end_req_t;

  // host verdict, HSR_END_LAT cycles after every frame-end request
  typedef struct packed {
    logic valid;
    logic deliver;
    logic dup;
  } hsr_host_verdict_t;

  // ===========================================================================
  // Frame streams into the transmit ports
  // ===========================================================================

  // one 32-bit word of a frame, first byte in [7:0]
  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [2:0]  nbytes;   // 4 except on eof; 0 only on a stomped eof
    logic        stomp;    // on eof: end the frame with TX_ER
    logic [31:0] data;
  } hsr_word_t;

  // local frame, presented with its first word
  typedef struct packed {
    logic [LEN_W-1:0]     length;   // bytes without FCS and without the HSR tag
    logic                 ts_req;
    logic [TS_TAG_W-1:0]  ts_tag;
    logic [HSR_SEQ_W-1:0] seq;
  } hsr_local_desc_t;

  // ===========================================================================
  // Host buffer status
  // ===========================================================================

  localparam int unsigned HOST_RING_FILL_W   = $clog2(HOST_RING_WORDS) + 1;
  localparam int unsigned HOST_RING_FRAMES_W = 9;
  localparam int unsigned HOST_EXP_FILL_W    = $clog2(HOST_EXP_WORDS) + 1;
  localparam int unsigned HOST_NRM_FILL_W    = $clog2(HOST_NRM_WORDS) + 1;
  localparam int unsigned HOST_UNSENT_W      = 7;

  typedef struct packed {
    logic [PORT_N-1:0][HOST_RING_FILL_W-1:0]   ring_fill;    // words held
    logic [PORT_N-1:0][HOST_RING_FRAMES_W-1:0] ring_frames;  // committed frames
    logic [HOST_EXP_FILL_W-1:0]                exp_fill;     // words held
    logic [HOST_NRM_FILL_W-1:0]                nrm_fill;
    logic [HOST_UNSENT_W-1:0]                  unsent;       // stored, not yet sent on every up port
  } hsr_host_status_t;

  // ===========================================================================
  // Events for the counters, one-cycle pulses per port
  // ===========================================================================

  typedef struct packed {
    logic received;    // every end record
    logic own_removed; // tagged, own source
    logic untagged;
    logic lsdu_err;
    logic crc_err;     // CRC error, RX_ER, runt, oversize or abort
  } hsr_parse_count_t;

  typedef struct packed {
    logic fwd_dup;
    logic host_dup;
  } hsr_dd_count_t;

  typedef struct packed {
    logic forwarded;     // frame ended and counted as sent on the other port
    logic not_admitted;
    logic dropped;       // bad frame dropped before it started, or flushed
    logic oversize_cut;
  } hsr_fwd_count_t;

  typedef struct packed {
    logic sent_fwd;
    logic sent_local;
    logic stomped;       // frame ended with TX_ER
  } hsr_tx_count_t;

  typedef struct packed {
    logic ring_drop;     // to-host frame the ring could not store
    logic delivered;
  } hsr_rx_count_t;

  typedef struct packed {
    logic tx_drop_size;  // host frame over the maximum or under 14 bytes
    logic tx_stored;
  } hsr_htx_count_t;

  // ===========================================================================
  // Register windows
  // ===========================================================================

  localparam int unsigned HSR_UNIT_CLK = 1;
  localparam int unsigned HSR_UNIT_DD  = 2;

endpackage
