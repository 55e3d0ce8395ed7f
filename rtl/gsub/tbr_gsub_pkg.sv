// =============================================================================
// tbr_gsub_pkg.sv : subscription supervision types and constants
// =============================================================================

package tbr_gsub_pkg;

  import tbr_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MEMBER_POS_W = 16;
  localparam int unsigned MWORD_W = 64;
  localparam int unsigned MWORD_MEMBERS = MWORD_W / MEMBER_POS_W;
  localparam int unsigned MWORD_N = MEMBER_N / MWORD_MEMBERS;
  localparam int unsigned MWORD_IDX_W = $clog2(MWORD_N);
  localparam int unsigned MWORD_AW = SUB_W + MWORD_IDX_W;
  localparam int unsigned COUNT_W = $clog2(MEMBER_N + 1);
  localparam int unsigned MEMBER_IDX_W = COUNT_W;

  localparam int unsigned OFF_W = 13;  // frame offsets and element ends
  localparam int unsigned LEN_SAT_W = 12;  // lengths saturate here
  localparam int unsigned INBUF_N = 32;
  localparam int unsigned INBUF_AW = $clog2(INBUF_N);

  localparam int unsigned SLOT_N = 256;
  localparam int unsigned SLOT_W = $clog2(SLOT_N);
  localparam int unsigned US_W = 32;
  localparam int unsigned TAL_W = 21;  // clamped milliseconds
  localparam int unsigned TAL_US_W = 31;

  localparam int unsigned EVQ_N = 32;
  localparam int unsigned EVQ_AW = $clog2(EVQ_N);
  localparam int unsigned CNT_N = 6;

  localparam logic [7:0] PDU_TAG_DEFAULT = 8'h61;
  localparam logic [7:0] DATA_TAG_DEFAULT = 8'hAB;
  localparam logic [7:0] TAG_TAL = 8'h81;
  localparam logic [7:0] TAG_BOOLEAN = 8'h83;
  localparam logic [7:0] TAG_STNUM = 8'h85;
  localparam logic [7:0] TAG_SQNUM = 8'h86;
  localparam logic [15:0] ETYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETYPE_GOOSE = 16'h88B8;

  // PDU start after the Ethertype and the 8-byte GOOSE header
  localparam int unsigned PDU_START = 22;
  localparam int unsigned PDU_START_VLAN = 26;
  localparam int unsigned FCS_BYTES = 4;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    logic       nested;
    logic [6:0] inner;
    logic [7:0] element;
  } member_pos_t;

  typedef struct packed {
    logic               enable;
    logic [COUNT_W-1:0] count;
    logic [7:0]         data_tag;
    logic [7:0]         pdu_tag;
  } sub_cfg_t;

  localparam sub_cfg_t SUB_CFG_RESET = '{
      enable: 1'b0,
      count: '0,
      data_tag: DATA_TAG_DEFAULT,
      pdu_tag: PDU_TAG_DEFAULT
  };

  // ===========================================================================
  // Walk result and pipeline operations
  // ===========================================================================

  typedef struct packed {
    logic        sof;
    logic        eof;
    logic        overrun;
    logic [2:0]  nbytes;
    logic [31:0] data;
  } inbuf_entry_t;

  typedef enum logic [2:0] {
    OUT_GOOD      = 3'd0,
    OUT_MALFORMED = 3'd1,
    OUT_CUT       = 3'd2,
    OUT_OVERRUN   = 3'd3,
    OUT_ABORT     = 3'd4
  } outcome_e;

  typedef struct packed {
    logic                valid;
    logic                subscribed;
    logic [SUB_W-1:0]    sub;
    outcome_e            outcome;
    logic [31:0]         stnum;
    logic [31:0]         sqnum;
    logic [31:0]         tal_ms;
    logic [MEMBER_N-1:0] data;
  } walk_result_t;

  typedef struct packed {
    logic [SUB_W-1:0]    sub;
    outcome_e            outcome;
    logic [31:0]         stnum;
    logic [31:0]         sqnum;
    logic [31:0]         stnum_m1;
    logic [31:0]         sqnum_m1;
    logic [TAL_US_W-1:0] tal_us;
    logic [MEMBER_N-1:0] data;
    logic [31:0]         ts_sec;
    logic [NS_W-1:0]     ts_ns;
  } frame_op_t;

  typedef enum logic [1:0] {
    OP_FRAME  = 2'd0,
    OP_CONFIG = 2'd1,
    OP_CHECK  = 2'd2
  } op_kind_e;

  typedef enum logic [1:0] {
    CAUSE_FRAME  = 2'd0,
    CAUSE_EXPIRY = 2'd1,
    CAUSE_CONFIG = 2'd2
  } cause_e;

  typedef struct packed {
    logic [31:0]          ts_sec;
    logic [NS_W-1:0]      ts_ns;
    logic [MEMBER_N-1:0]  data;
    logic [QUALITY_W-1:0] quality;
    cause_e               cause;
    logic [SUB_W-1:0]     sub;
  } event_t;

  localparam int unsigned EVENT_W = $bits(event_t);

  // quality bits
  localparam int unsigned Q_VALID = 0;
  localparam int unsigned Q_EXPIRED = 1;
  localparam int unsigned Q_OOS = 2;

  // counters
  localparam int unsigned CNT_MALFORMED = 0;
  localparam int unsigned CNT_CUTOFF = 1;
  localparam int unsigned CNT_OOS = 2;
  localparam int unsigned CNT_EXPIRED = 3;
  localparam int unsigned CNT_OVERRUN = 4;
  localparam int unsigned CNT_START_LOST = 5;

  // ===========================================================================
  // Register map (byte offsets in window 4)
  // ===========================================================================

  localparam logic [15:0] REG_INFO = 16'h0000;
  localparam logic [15:0] REG_NOW_US = 16'h0004;
  localparam logic [15:0] REG_EVQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_EVQ_ENTRY0 = 16'h0014;
  localparam logic [15:0] REG_EVQ_ENTRY1 = 16'h0018;
  localparam logic [15:0] REG_EVQ_ENTRY2 = 16'h001C;
  localparam logic [15:0] REG_EVQ_ENTRY3 = 16'h0020;
  localparam logic [15:0] REG_CNT_BASE = 16'h0040;
  localparam logic [15:0] REG_STG_CONFIG = 16'h0100;
  localparam logic [15:0] REG_STG_TAGS = 16'h0104;
  localparam logic [15:0] REG_STG_MEMBER = 16'h0140;
  localparam logic [15:0] REG_SUB_COMMAND = 16'h0180;
  localparam logic [15:0] REG_SUB_STATUS = 16'h1000;

  localparam logic [1:0] CMD_COMMIT = 2'd0;
  localparam logic [1:0] CMD_LOAD = 2'd1;

  localparam logic [31:0] INFO_VALUE = {8'd0, 8'(EVQ_N), 8'(MEMBER_N), 8'(SUB_N)};

endpackage
