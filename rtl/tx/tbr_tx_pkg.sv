// =============================================================================
// tbr_tx_pkg.sv : transmit path types and constants
// =============================================================================

package tbr_tx_pkg;

  import tbr_pkg::*;

  // ===========================================================================
  // Template store
  // ===========================================================================

  localparam int unsigned TPL_SLOT_WORDS = TEMPLATE_MAX / 4;
  localparam int unsigned TPL_WORDS = PUB_N * TPL_SLOT_WORDS;
  localparam int unsigned TPL_ADDR_W = $clog2(TPL_WORDS);
  localparam int unsigned STG_ADDR_W = $clog2(TPL_SLOT_WORDS);
  localparam int unsigned TPL_LEN_MIN = HOST_TX_MIN;

  // ===========================================================================
  // Frame layout
  // ===========================================================================

  localparam int unsigned FLEN_W = 11;  // frame bytes DA through RCT, at most 1,524
  localparam int unsigned PAD_END = 60;  // payload and pad, without RCT
  localparam int unsigned EXP_FRAME_MAX = TEMPLATE_MAX + RCT_BYTES;
  localparam int unsigned NRM_FRAME_MAX = HOST_TX_MAX + RCT_BYTES;
  localparam logic [15:0] VLAN_TPID = 16'h8100;

  // ===========================================================================
  // LAN buffers and queues
  // ===========================================================================

  localparam int unsigned EXP_WORDS = 256;
  localparam int unsigned EXP_ADDR_W = $clog2(EXP_WORDS);
  localparam int unsigned NRM_WORDS = 512;
  localparam int unsigned NRM_ADDR_W = $clog2(NRM_WORDS);
  localparam int unsigned EXP_WORDS_MAX = (EXP_FRAME_MAX + 7) / 8;
  localparam int unsigned NRM_WORDS_MAX = (NRM_FRAME_MAX + 7) / 8;

  // The proofs run the queues with four descriptors each.
`ifdef TBR_TX_PROOF_SIZE
  localparam int unsigned EXP_DESC_N = 4;
  localparam int unsigned NRM_DESC_N = 4;
`else
  localparam int unsigned EXP_DESC_N = 16;
  localparam int unsigned NRM_DESC_N = 32;
`endif

  localparam int unsigned EXP_DESC_W = $clog2(EXP_DESC_N);
  localparam int unsigned NRM_DESC_W = $clog2(NRM_DESC_N);
  localparam int unsigned WORD_IDX_W = 8;  // 64-bit words of one frame, at most 191

  // ===========================================================================
  // GMII side
  // ===========================================================================

  localparam int unsigned TX_FIFO_DEPTH = 8;
  localparam int unsigned PREAMBLE_N = 7;
  localparam int unsigned GAP_N = 12;
  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD_BYTE = 8'hD5;
  localparam int unsigned ALIVE_CYCLES = 576;  // about 1 us of core cycles

  // SFD stamp correction: minus 1.5 core periods, plus half a nanosecond for
  // rounding, as -3 ns and a fraction
  localparam logic [31:0] STAMP_FRAC_ADD = 32'hE42C_8591;
  localparam int unsigned STAMP_NS_SUB = 3;
  localparam int unsigned STAMP_FIFO_N = 16;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic [FLEN_W-1:0]   length;
    logic                rct;
    logic                ts_req;
    logic [TS_TAG_W-1:0] tag;
  } nrm_desc_t;

  // one entry of the transmit FIFO; none closes a preamble without a frame
  typedef struct packed {
    logic        none;
    logic        last;
    logic [2:0]  bytes_m1;
    logic [63:0] data;
  } tx_word_t;

  typedef struct packed {
    logic [TS_TAG_W-1:0] tag;
    tstamp_t             ts;
  } stamp_t;

  // byte lane source of one frame byte
  typedef enum logic [2:0] {
    SRC_PAYLOAD,
    SRC_ZERO,
    SRC_RCT,
    SRC_STNUM,
    SRC_SQNUM,
    SRC_TAL,
    SRC_T
  } byte_src_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // payload end padded to the minimum
  function automatic logic [FLEN_W-1:0] pad_end(input logic [FLEN_W-1:0] length);
    return (length < FLEN_W'(PAD_END)) ? FLEN_W'(PAD_END) : length;
  endfunction

  // 64-bit words of a frame of the given byte length
  function automatic logic [WORD_IDX_W-1:0] words_of(input logic [FLEN_W-1:0] length);
    logic [FLEN_W-1:0] rounded;
    rounded = length + FLEN_W'(7);
    return WORD_IDX_W'(rounded >> 3);
  endfunction

  // source of the byte at position pos behind the payload
  function automatic byte_src_e tail_src(input logic [FLEN_W-1:0] pos,
                                         input logic [FLEN_W-1:0] pad_pos, input logic rct);
    logic [FLEN_W-1:0] rct_pos;
    rct_pos = pos - pad_pos;
    if (pos < pad_pos) return SRC_ZERO;
    else if (rct && rct_pos < FLEN_W'(RCT_BYTES)) return SRC_RCT;
    else return SRC_ZERO;
  endfunction

  // RCT byte k (0 to 5), LanId nibble left zero
  function automatic logic [7:0] rct_byte(input logic [15:0] seq, input logic [11:0] lsdu,
                                          input logic [2:0] idx);
    case (idx)
      3'd0:    return seq[15:8];
      3'd1:    return seq[7:0];
      3'd2:    return {4'h0, lsdu[11:8]};
      3'd3:    return lsdu[7:0];
      3'd4:    return PRP_SUFFIX[15:8];
      default: return PRP_SUFFIX[7:0];
    endcase
  endfunction

endpackage
